#!/usr/bin/env python3
# ============================================================================
# check_channel.py : NumPy cross-check of the channel model
# ============================================================================

import argparse
import ctypes
import math
import pathlib
import subprocess
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent

MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1
DECIMATION = {0: 4, 1: 8, 2: 2}
MIN_CHIPS = {0: 512, 1: 256, 2: 512}
BAND_NAMES = {0: "L1", 1: "G1", 2: "L5"}

START, STOP, CODE_RATE, CARRIER_RATE, SLEW, TAP_OFFSETS, LOOP_MODE, BANDWIDTH = range(1, 9)
APPLIED, BAD_CHANNEL, BAD_FIELD, OUT_OF_ORDER, LATE, STOPPED, NOT_IDLE = range(7)
STOP_COMMAND, STOP_OVERRUN, STOP_TIMEBASE, STOP_CONFIG = 1, 2, 3, 5
FIRST, SLEW_FLAG, RATE_FLAG, FINAL = 0x01, 0x02, 0x04, 0x40
BPSK, BOC11, CBOC = 0, 1, 2
NO_SECONDARY = 4000

# Epochs of a channel the model holds back for late commands and TICs
CHECKPOINTS_HELD = 16

# Samples after a TIC or an overrun at which the model hears of it. The
# commands that channel 1 gets for the epoch in progress are applied, which
# means the hardware runs up to 10,000 samples behind, so a latch can only
# be seen after that.
TIC_DELAY = 12000
STOP_DELAY = 3000

# Carrier table of the correlator, amplitude 31
K64 = np.arange(64)
COS31 = np.round(31 * np.cos(2 * np.pi * K64 / 64)).astype(np.int64)
SIN31 = np.round(31 * np.sin(2 * np.pi * K64 / 64)).astype(np.int64)

# ============================================================================
# C model through ctypes
# ============================================================================


def load_model(build):
    build.mkdir(parents=True, exist_ok=True)
    library = build / "libkg_channel.so"
    subprocess.run(
        ["cc", "-std=c11", "-O2", "-Wall", "-Wextra", "-fPIC", "-shared",
         "-o", str(library), str(HERE / "kg_channel.c"), "-lm"],
        check=True)
    model = ctypes.CDLL(str(library.resolve()))
    u32 = ctypes.c_uint
    u64 = ctypes.c_ulonglong
    words = ctypes.POINTER(u32)
    model.kgm_codemem_write.argtypes = [ctypes.c_int] + [u32] * 4
    model.kgm_chan_config.argtypes = [ctypes.c_int, ctypes.c_int, u32]
    model.kgm_chan_push.argtypes = [ctypes.c_int] * 4 + [u32] * 3
    model.kgm_chan_push.restype = ctypes.c_int
    model.kgm_chan_resolve.argtypes = [ctypes.c_int] * 3
    model.kgm_band_sample.argtypes = [ctypes.c_int, u64, ctypes.c_int, ctypes.c_int]
    model.kgm_band_sample_blanked.argtypes = [ctypes.c_int, u64] + [ctypes.c_int] * 3
    model.kgm_record_pop.argtypes = [words]
    model.kgm_chan_record_pop.argtypes = [ctypes.c_int, words]
    model.kgm_chan_prompt_double.argtypes = [ctypes.c_int, ctypes.POINTER(ctypes.c_double),
                                             ctypes.POINTER(ctypes.c_double)]
    model.kgm_chan_stop.argtypes = [ctypes.c_int, ctypes.c_int, u64]
    model.kgm_chan_tic.argtypes = [ctypes.c_int, u64, words]
    model.kgm_chan_tic.restype = ctypes.c_int
    return model


def pop_channel(model, channel):
    buffer = (ctypes.c_uint * 16)()
    records = []
    while model.kgm_chan_record_pop(channel, buffer):
        records.append(list(buffer))
    return records


# ============================================================================
# Codes
# ============================================================================


def parity(value):
    return bin(value).count("1") & 1


def lfsr_code(lfsr, length):
    feedback1, output1, state1, feedback2, output2, state2 = lfsr
    chips = np.zeros(length, dtype=np.int64)
    for j in range(length):
        chips[j] = parity(state1 & output1) ^ parity(state2 & output2)
        state1 = ((state1 << 1) | parity(state1 & feedback1)) & 0x3FFF
        state2 = ((state2 << 1) | parity(state2 & feedback2)) & 0x3FFF
    return chips


class CodeMemory:
    def __init__(self, rng):
        self.words = rng.integers(0, 1 << 32, size=(4096, 4), dtype=np.uint64)
        # The word of an absent secondary code has bit 0 clear
        self.words[NO_SECONDARY, 0] &= np.uint64(0xFFFFFFFE)
        self.bits = np.unpackbits(
            self.words.astype("<u4").view(np.uint8), bitorder="little").astype(np.int64)

    def chips(self, base, length):
        return self.bits[(base + np.arange(length)) % (1 << 19)]

    def load(self, model):
        for word in range(4096):
            model.kgm_codemem_write(word, *(int(v) for v in self.words[word]))


# ============================================================================
# Channel set-up
# ============================================================================


def config_words(cfg):
    words = [0] * 26
    pilot, data = cfg["pilot"], cfg["data"]
    words[0] = (cfg["band"] | (int("base" in pilot) << 2) | (int("base" in data) << 3)
                | (cfg["data_enable"] << 4) | (cfg["modulation"] << 5)
                | (cfg.get("dump_enable", 1) << 9))
    words[1] = cfg["length"] | (cfg["periods"] << 16)
    words[2] = cfg["pilot_secondary"][0] | (cfg["data_secondary"][0] << 8) \
        | (cfg["pilot_secondary"][1] << 16)
    words[3] = cfg["data_secondary"][1]
    for offset, component in ((4, pilot), (8, data)):
        if "lfsr" in component:
            fb1, out1, init1, fb2, out2, init2 = component["lfsr"]
            words[offset:offset + 4] = [fb1 | (out1 << 16), init1, fb2 | (out2 << 16), init2]
    words[12] = pilot.get("base", 0)
    words[13] = data.get("base", 0)
    ve, e, late, vl = cfg["taps"]
    words[14] = (ve & 0xFFFF) | ((e & 0xFFFF) << 16)
    words[15] = (late & 0xFFFF) | ((vl & 0xFFFF) << 16)
    words[16] = cfg["fraction"]
    words[17] = cfg["chip"] | (cfg["k"] << 16) | (cfg["m"] << 24)
    words[18] = cfg["carrier"]
    words[19] = cfg["cycles"] & MASK32
    words[20] = cfg["code_rate"]
    words[21] = cfg["carrier_rate"] & MASK32
    return words


def component_codes(cfg, memory, which):
    component = cfg[which]
    if "base" in component:
        primary = memory.chips(component["base"], cfg["length"])
    else:
        primary = lfsr_code(component["lfsr"], cfg["length"])
    length, word = cfg[which + "_secondary"]
    secondary = memory.bits[word * 128 + np.arange(length)]
    return primary, secondary


# ============================================================================
# Records
# ============================================================================


def header(kind, band, channel):
    return kind | (band << 4) | (channel << 6)


def status_record(band, channel, command, status):
    words = [0] * 16
    words[0] = header(2, band, channel) | (status << 16) | (command["opcode"] << 24)
    words[1] = command["tag"]
    words[2] = command["epoch"] & MASK32
    words[3] = command["low"] & MASK32
    words[4] = command["high"] & MASK32
    return words


def stop_record(band, channel, reason, epoch, next_index):
    words = [0] * 16
    words[0] = header(3, band, channel) | (reason << 16)
    words[2] = epoch & MASK32
    words[3] = next_index & MASK32
    words[4] = next_index >> 32
    return words


def dump_record(band, channel, epoch, flags, count, last, sums):
    words = [0] * 16
    words[0] = header(1, band, channel) | (flags << 16)
    words[1] = epoch & MASK32
    words[2] = (count & 0xFFFFFF) | ((last & 0xFF) << 24)
    words[3] = (last >> 8) & MASK32
    words[4:16] = [value & MASK32 for value in sums]
    return words


# ============================================================================
# Reference correlation on the code-sequence grid
# ============================================================================


def replica(chip, g, primary, secondary, k_base, length, modulation, data):
    code = primary[chip % length] ^ secondary[(k_base + chip // length) % len(secondary)]
    value = 1 - 2 * code
    sc1 = np.where(g < (1 << 31), 1, -1)
    sc6 = np.where(((g * 12) >> 32) % 2 == 0, 1, -1)
    if modulation == BOC11:
        return value * sc1
    if modulation == CBOC:
        return value * (3 * sc1 + sc6) if data else value * (3 * sc1 - sc6)
    return value


def reference(cfg, memory, samples, end_index, commands, channel, stop_at=None):
    """Expected records of one channel, and its epochs for TIC checks.

    The code phase is kept as an unwrapped count of chips (times 2^32) on
    the code sequence, with epoch e0 starting at zero. Epochs end on
    multiples of the epoch length M L, and a slew moves the count."""
    band, length, periods = cfg["band"], cfg["length"], cfg["periods"]
    epoch_chips = length * periods
    minimum = MIN_CHIPS[band]
    samples_i, samples_q, blanked = samples
    pilot, pilot_secondary = component_codes(cfg, memory, "pilot")
    data, data_secondary = component_codes(cfg, memory, "data")

    start_chips = cfg["m"] * length + cfg["chip"]
    k_pilot = cfg["k"] - cfg["m"]
    k_data = cfg["k"] % len(data_secondary) - cfg["m"]
    position = (start_chips << 32) + cfg["fraction"]
    carrier = ((cfg["cycles"] & MASK32) << 32) | cfg["carrier"]
    code_rate = cfg["code_rate"]
    carrier_rate = signed32(cfg["carrier_rate"] & MASK32)
    taps = list(cfg["taps"])
    base = 0
    left = epoch_chips - start_chips
    lengthen = left < minimum or (left == minimum and cfg["fraction"] != 0)
    end = 2 * epoch_chips if lengthen else epoch_chips

    n, epoch = cfg["n0"], cfg["e0"]
    start_command = dict(opcode=START, tag=cfg["tag"], epoch=epoch,
                         low=n & MASK32, high=n >> 32)
    records = [status_record(band, channel, start_command, APPLIED)]
    epochs = []
    pending = None
    flags = FIRST
    queued = [dict(c) for c in commands]

    while True:
        # Boundary of `epoch` at sample n
        if stop_at is not None and n == stop_at[0]:
            if pending:
                records.append(pending)
            records.append(stop_record(band, channel, stop_at[1], epoch, n))
            records += [status_record(band, channel, c, STOPPED) for c in queued]
            break
        if n >= end_index:
            break
        due = [c for c in queued if c["epoch"] <= epoch]
        queued = [c for c in queued if c["epoch"] > epoch]
        stop = any(c["opcode"] == STOP and c["epoch"] == epoch and c["outcome"] == APPLIED
                   for c in due)
        if pending:
            if stop:
                pending[0] |= FINAL << 16
            records.append(pending)
        slew = None
        for c in due:
            if c["epoch"] < epoch or c["outcome"] != APPLIED:
                records.append(status_record(band, channel, c, LATE))
                continue
            if c["opcode"] == CODE_RATE:
                code_rate = c["low"]
                flags |= RATE_FLAG
            elif c["opcode"] == CARRIER_RATE:
                carrier_rate = signed32(c["low"])
                flags |= RATE_FLAG
            elif c["opcode"] == SLEW:
                slew = signed32(c["low"])
            elif c["opcode"] == TAP_OFFSETS:
                halves = [c["low"] & 0xFFFF, c["low"] >> 16, c["high"] & 0xFFFF, c["high"] >> 16]
                taps = [h - 0x10000 if h >> 15 else h for h in halves]
            records.append(status_record(band, channel, c, APPLIED))
        if stop:
            records.append(stop_record(band, channel, STOP_COMMAND, epoch, n))
            records += [status_record(band, channel, c, STOPPED) for c in queued]
            break
        if slew is not None:
            flags |= SLEW_FLAG
            slewed = (position >> 32) + (slew >> 8)
            base = epoch_chips * (slewed // epoch_chips)
            end = base + epoch_chips
            fractional = (slew & 0xFF) != 0 or (epoch == cfg["e0"] and cfg["fraction"] != 0)
            if end - slewed < minimum or (end - slewed == minimum and fractional):
                end += epoch_chips
            position += slew << 24

        # Samples of this epoch, cut short by a reported stop
        count = -(-((end << 32) - position) // code_rate)
        cut = stop_at is not None and stop_at[0] < n + count
        if cut:
            count = stop_at[0] - n
        last = n + count - 1
        if last >= end_index:
            break
        step = np.arange(count, dtype=np.int64)
        index = n + step
        phase = position + step * code_rate
        theta = ((np.uint64(carrier) + step.astype(np.uint64)
                  * np.uint64(carrier_rate & MASK64)) & np.uint64(MASK32)).astype(np.int64)
        top = theta >> 26
        s_i = samples_i[index]
        s_q = samples_q[index]
        w_i = s_i * COS31[top] + s_q * SIN31[top]
        w_q = s_q * COS31[top] - s_i * SIN31[top]
        sums = []
        for offset in (taps[0], taps[1], 0, taps[2], taps[3]):
            tap = phase + offset * (1 << 24)
            r = replica(tap >> 32, tap & MASK32, pilot, pilot_secondary, k_pilot, length,
                        cfg["modulation"], False)
            sums += [int(np.sum(w_i * r)), int(np.sum(w_q * r))]
        if cfg["data_enable"]:
            r = replica(phase >> 32, phase & MASK32, data, data_secondary, k_data, length,
                        cfg["modulation"], True)
            sums += [int(np.sum(w_i * r)), int(np.sum(w_q * r))]
        else:
            sums += [0, 0]
        epochs.append(dict(epoch=epoch, begin=n, last=last, position=position,
                           carrier=carrier, code_rate=code_rate, carrier_rate=carrier_rate,
                           base=base, k_pilot=k_pilot, length=length,
                           pilot_secondary=len(pilot_secondary)))
        if cut:
            records.append(stop_record(band, channel, stop_at[1], epoch, stop_at[0]))
            records += [status_record(band, channel, c, STOPPED) for c in queued]
            break

        pending = None
        if cfg.get("dump_enable", 1):
            pending = dump_record(band, channel, epoch, flags, count, last, sums)
        position += count * code_rate
        carrier = (carrier + count * carrier_rate) & MASK64
        n = last + 1
        epoch += 1
        base, end = end, end + epoch_chips
        flags = 0
    return records, epochs


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


def reference_tic(cfg, epochs, sample):
    for info in epochs:
        if info["begin"] <= sample <= info["last"]:
            step = sample - info["begin"]
            phase = info["position"] + step * info["code_rate"]
            chips = phase >> 32
            carrier = (info["carrier"] + step * info["carrier_rate"]) & MASK64
            words = [0] * 16
            words[3] = info["epoch"] & MASK32
            m = (chips - info["base"]) // info["length"]
            j = chips % info["length"]
            k = (info["k_pilot"] + chips // info["length"]) % info["pilot_secondary"]
            words[4] = (m & 0xFF) | (j << 8) | (k << 24)
            words[5] = phase & MASK32
            words[6] = carrier & MASK32
            words[7] = carrier >> 32
            words[8] = info["code_rate"]
            words[9] = info["carrier_rate"] & MASK32
            return words
    return None


# ============================================================================
# Scenario
# ============================================================================


def rate(chips_per_sample):
    return int(round(chips_per_sample * (1 << 32)))


def channel_set():
    """Seven channels over the three sub-bands, with their commands."""
    lfsr10 = (0x204, 0x200, 0x3FF, 0x3A6, 0x022, 0x3FF)
    lfsr14 = (0x2A03, 0x1001, 0x1ABC, 0x3C41, 0x0300, 0x2222)
    common = dict(fraction=0, chip=0, k=0, m=0, carrier=0, cycles=0, carrier_rate=0,
                  data_enable=0, data=dict(base=0), data_secondary=(1, NO_SECONDARY))
    channels = {}

    # GPS-like LFSR code with a rate change and a slew back that lengthens
    channels[0] = dict(common, band=0, modulation=BPSK, length=1023, periods=1,
                       pilot=dict(lfsr=lfsr10), pilot_secondary=(1, NO_SECONDARY),
                       taps=(-256, -128, 128, 256), fraction=0x12345678, chip=100,
                       carrier=0x80000000, cycles=-3, code_rate=rate(0.1) + 1234,
                       carrier_rate=rate(0.013), n0=1500, e0=40, tag=1,
                       commands=[(CODE_RATE, 42, rate(0.1) - 777, 0),
                                 (CARRIER_RATE, 42, -rate(0.021) & MASK32, 0),
                                 (SLEW, 43, -320 & MASK32, 0),
                                 (STOP, 48, 0, 0)])

    # Memory codes, CBOC, both secondary codes, a forward slew over two
    # periods, and commands pushed for the epoch in progress or the next
    channels[1] = dict(common, band=0, modulation=CBOC, length=1023, periods=1,
                       pilot=dict(base=12345), data=dict(base=400000),
                       pilot_secondary=(25, 100), data_secondary=(4, 101), data_enable=1,
                       taps=(-64, -32, 32, 64), chip=5, k=7, fraction=0xF0000000,
                       carrier=0x11111111, code_rate=rate(0.1),
                       carrier_rate=-rate(0.031) & MASK32, n0=3000, e0=7, tag=2,
                       commands=[(SLEW, 9, (2 * 1023 + 7) * 256 + 128, 0),
                                 (TAP_OFFSETS, 10, (-96 & 0xFFFF) | ((-48 & 0xFFFF) << 16),
                                  48 | (96 << 16))],
                       timed=[(40000, CARRIER_RATE, "next", -rate(0.02) & MASK32, 0, 1),
                              (52000, CODE_RATE, "current", rate(0.1) + 4321, 0, 1),
                              (63000, TAP_OFFSETS, "current", 0, 0, 0),
                              (70000, STOP, 17, 0, 0, None)])

    # BOC(1,1), 14-stage LFSR, two periods an epoch, a lengthened first
    # epoch, offsets of eight chips and a slew back over three periods
    channels[2] = dict(common, band=0, modulation=BOC11, length=300, periods=2,
                       pilot=dict(lfsr=lfsr14), data=dict(lfsr=lfsr10),
                       pilot_secondary=(5, 102), data_secondary=(3, 103), data_enable=1,
                       taps=(-2048, -700, 700, 2048), chip=250, m=1, k=3,
                       code_rate=rate(0.07), carrier_rate=rate(0.2), n0=777, e0=0, tag=3,
                       commands=[(SLEW, 3, -((3 * 300 + 10) * 256 + 5) & MASK32, 0),
                                 (CODE_RATE, 5, rate(0.09), 0),
                                 (STOP, 12, 0, 0)])

    # G1 with a slew of minus one chip that lengthens the epoch
    channels[3] = dict(common, band=1, modulation=BPSK, length=255, periods=4,
                       pilot=dict(base=77777), pilot_secondary=(10, 104),
                       taps=(-512, -256, 256, 512), code_rate=rate(0.1) + 99,
                       carrier_rate=rate(0.0071), n0=200, e0=1000, tag=4,
                       commands=[(SLEW, 1002, -256 & MASK32, 0),
                                 (STOP, 1005, 0, 0)])

    # L5 with a lengthened first epoch, a start sample in the past and an
    # overrun reported by the hardware
    channels[4] = dict(common, band=2, modulation=BPSK, length=2046, periods=1,
                       pilot=dict(base=3333), data=dict(base=99999),
                       pilot_secondary=(20, 105), data_secondary=(10, 106), data_enable=1,
                       taps=(-192, -96, 96, 192), chip=2000, k=19,
                       code_rate=rate(0.25) - 5000, carrier_rate=-rate(0.0123) & MASK32,
                       n0=20000, e0=5, tag=5, push_at=23000, stop_at=(70000, STOP_OVERRUN),
                       commands=[(CARRIER_RATE, 7, rate(0.004), 0),
                                 (STOP, 100, 0, 0)])

    # L5 with a primary code of five chips, so that taps reach over
    # several periods and secondary chips
    channels[5] = dict(common, band=2, modulation=BOC11, length=5, periods=103,
                       pilot=dict(base=5555), pilot_secondary=(7, 107),
                       taps=(-2048, -1000, 1500, 2048), chip=3, k=6, m=50,
                       code_rate=rate(0.2) + 17, carrier_rate=rate(0.05), n0=100, e0=3,
                       tag=6, commands=[(SLEW, 6, -(7 * 256 + 200) & MASK32, 0),
                                        (STOP, 30, 0, 0)])

    # G1 again with dumps off, so that only statuses and the stop appear
    channels[6] = dict(channels[3], dump_enable=0, tag=7, n0=333)
    return channels


def compare(name, want, have):
    if want == have:
        print(f"{name}: {len(want)} records match")
        return 0
    print(f"{name}: MISMATCH ({len(have)} records against {len(want)})")
    for number, (w, h) in enumerate(zip(want, have)):
        if w != h:
            print(f"  first difference at record {number}")
            print(f"  want {[hex(v) for v in w]}")
            print(f"  have {[hex(v) for v in h]}")
            break
    return 1


def epoch_of(cfg, memory, samples, index):
    """Epoch of sample `index`, from the reference with the commands so far."""
    _, epochs = reference(cfg, memory, samples, index + 1, cfg["queue"], 0)
    for info in epochs:
        if info["begin"] <= index <= info["last"]:
            return info["epoch"]
    return epochs[-1]["epoch"] + 1 if epochs else cfg["e0"]


def check_channels(model, rng, memory, channels=None, lengths=None):
    if channels is None:
        channels = channel_set()
        lengths = {0: 160000, 1: 90000, 2: 100000}
    samples = {band: (rng.integers(-7, 8, size=n).astype(np.int64),
                      rng.integers(-7, 8, size=n).astype(np.int64),
                      rng.random(n) < 2e-5)
               for band, n in lengths.items()}
    model.kgm_chan_reset()
    memory.load(model)
    for channel, cfg in channels.items():
        for word, value in enumerate(config_words(cfg)):
            model.kgm_chan_config(channel, word, value)
        cfg["queue"] = []

    failures = 0
    tic_answers = []
    for band in (0, 1, 2):
        samples_i, samples_q, blanked = samples[band]
        events = []
        for channel, cfg in channels.items():
            if cfg["band"] != band:
                continue
            push_at = cfg.get("push_at", 0)
            events.append((push_at, channel, None))
            for opcode, epoch, low, high in cfg["commands"]:
                events.append((push_at, channel, (opcode, epoch, low, high, None)))
            for at, opcode, epoch, low, high, applied in cfg.get("timed", []):
                events.append((at, channel, (opcode, epoch, low, high, applied)))
        events.sort(key=lambda event: event[0])
        resolves = []
        align = 8 // DECIMATION[band] if DECIMATION[band] < 8 else 1
        tic_samples = [align * (k * 6007 // align) for k in range(1, lengths[band] // 6007)]
        members = [c for c, cfg in channels.items() if cfg["band"] == band]
        asked = []
        for index in range(lengths[band]):
            # Ask each TIC late, and again while the model waits for an outcome
            if tic_samples and index == tic_samples[0] + TIC_DELAY:
                asked += [(channel, tic_samples[0]) for channel in members]
                tic_samples.pop(0)
            if index % 1000 == 0 or index == lengths[band] - 1:
                asked = [query for query in asked
                         if not ask_tic(model, channels, query, tic_answers)]
            while events and events[0][0] == index:
                _, channel, detail = events.pop(0)
                cfg = channels[channel]
                if detail is None:
                    status = model.kgm_chan_push(channel, START, 0, cfg["tag"], cfg["e0"],
                                                 cfg["n0"] & MASK32, cfg["n0"] >> 32)
                    failures += int(status != 0)
                    continue
                # The hardware has decided every earlier command of the
                # channel by the time a later one can be late
                for pending in [r for r in resolves if r[1] == channel]:
                    model.kgm_chan_resolve(*pending[1:])
                    resolves.remove(pending)
                opcode, epoch, low, high, applied = detail
                if epoch in ("next", "current"):
                    newest = epoch_of(cfg, memory, samples[band], index - 1)
                    epoch = newest + (1 if epoch == "next" else 0)
                tag = 100 + len(cfg["queue"])
                command = dict(opcode=opcode, epoch=epoch, low=low, high=high, tag=tag,
                               outcome=LATE if applied == 0 else APPLIED)
                cfg["queue"].append(command)
                status = model.kgm_chan_push(channel, opcode, 0, tag, epoch, low, high)
                failures += int(status != 0)
                # Before the first sample the start epoch is one past the
                # newest, so its commands wait for the hardware's outcome,
                # which the reference takes as applied.
                if applied is None and epoch == cfg["e0"] and index <= cfg["n0"]:
                    applied = 1
                if applied is not None:
                    resolves.append((index + 2500, channel, tag, applied))
            for pending in [r for r in resolves if r[0] == index]:
                model.kgm_chan_resolve(*pending[1:])
                resolves.remove(pending)
            for channel in members:
                stop_at = channels[channel].get("stop_at")
                if stop_at and index == stop_at[0] + STOP_DELAY:
                    model.kgm_chan_stop(channel, stop_at[1], stop_at[0])
            model.kgm_band_sample_blanked(band, index, int(samples_i[index]),
                                          int(samples_q[index]), int(blanked[index]))
        for channel, sample in asked:
            failures += 1
            print(f"TIC channel {channel} sample {sample}: no answer by the end of the run")

    for channel, cfg in channels.items():
        want, epochs = reference(cfg, memory, samples[cfg["band"]], lengths[cfg["band"]],
                                 cfg["queue"], channel, stop_at=cfg.get("stop_at"))
        cfg["epochs"] = epochs
        have = pop_channel(model, channel)
        failures += compare(f"channel {channel} ({BAND_NAMES[cfg['band']]}, "
                            f"{len(epochs)} epochs)", want, have)

    failures += check_tic(model, channels, tic_answers)
    return failures


def ask_tic(model, channels, query, answers):
    channel, sample = query
    tic = sample * DECIMATION[channels[channel]["band"]]
    buffer = (ctypes.c_uint * 16)()
    got = model.kgm_chan_tic(channel, tic, buffer)
    if got < 0:
        return False
    answers.append((channel, tic, got, list(buffer)))
    return True


def expected_tic(cfg, channel, tic):
    """Expected answer and record of a TIC, from the reference epochs."""
    band = cfg["band"]
    sample = tic // DECIMATION[band]
    words = reference_tic(cfg, cfg["epochs"], sample)
    if words is None:
        if sample < cfg["n0"]:
            return 0, [0] * 16
        words = [0] * 16
        words[0] = 1 << 24
    words[0] |= header(4, band, channel)
    words[1] = tic & MASK32
    words[2] = tic >> 32
    return 1, words


def check_tic(model, channels, answers):
    failures = 0
    buffer = (ctypes.c_uint * 16)()

    # Answers given during the run, and the first samples of the epochs the
    # model still holds, which latch the updates of their boundary.
    queries = list(answers)
    for channel, cfg in channels.items():
        step = DECIMATION[cfg["band"]]
        align = 8 // step if step < 8 else 1
        for info in cfg["epochs"][-(CHECKPOINTS_HELD - 1):]:
            sample = -(-info["begin"] // align) * align
            got = model.kgm_chan_tic(channel, sample * step, buffer)
            queries.append((channel, sample * step, got, list(buffer)))
        after = cfg["epochs"][-1]["last"] + 1
        tic = -(-after * step // 8) * 8
        got = model.kgm_chan_tic(channel, tic, buffer)
        queries.append((channel, tic, got, list(buffer)))
        got = model.kgm_chan_tic(channel, 0, buffer)
        queries.append((channel, 0, got, list(buffer)))

    for channel, tic, got, words in queries:
        want_got, want = expected_tic(channels[channel], channel, tic)
        if got != want_got or (got == 1 and words != want):
            failures += 1
            print(f"TIC channel {channel} count {tic}: MISMATCH")
            print(f"  want {want_got} {[hex(v) for v in want]}")
            print(f"  have {got} {[hex(v) for v in words]}")
    latched = sum(1 for q in queries if q[2] == 1 and not q[3][0] >> 24 & 1)
    print(f"TIC latches: {len(queries)} asked, {latched} latched, "
          f"{'match' if failures == 0 else 'MISMATCH'}")
    return failures


# ============================================================================
# Random channel sets
# ============================================================================


def random_lfsr(rng):
    stages = int(rng.integers(3, 15))
    mask = (1 << stages) - 1
    words = []
    for _ in range(2):
        feedback = int(rng.integers(1, mask + 1)) | (1 << (stages - 1))
        words += [feedback, int(rng.integers(1, mask + 1)), int(rng.integers(1, mask + 1))]
    return tuple(words)


def random_component(rng):
    if rng.random() < 0.5:
        return dict(lfsr=random_lfsr(rng))
    return dict(base=int(rng.integers(0, 1 << 19)))


def random_secondary(rng):
    length = int(rng.choice([1, 1, int(rng.integers(2, 129))]))
    return (length, int(rng.integers(0, 4096)))


def random_channel(rng, band, number):
    minimum = MIN_CHIPS[band]
    largest = (1 << 31) if band != 1 else (1 << 30)
    # A code of at least three chips reaches the minimum epoch within 255
    # periods on every sub-band
    if rng.random() < 0.3:
        length = int(rng.integers(3, 40))
    else:
        length = int(rng.integers(40, 2500))
    periods = max(1, -(-minimum // length)) + int(rng.integers(0, 3))
    periods = min(periods, 255)
    epoch_chips = length * periods
    # Epochs of 2,000 to 9,000 samples keep the run short
    code_rate = min(int(largest * 0.98),
                    int(epoch_chips * (1 << 32) / rng.integers(2000, 9000)))
    pilot_secondary = random_secondary(rng)
    data_secondary = random_secondary(rng)
    taps = sorted(int(v) for v in rng.integers(-2048, 2049, size=4))
    return dict(band=band, modulation=int(rng.integers(0, 3)), length=length,
                periods=periods, pilot=random_component(rng), data=random_component(rng),
                pilot_secondary=pilot_secondary, data_secondary=data_secondary,
                data_enable=int(rng.integers(0, 2)), taps=tuple(taps),
                chip=int(rng.integers(0, length)), m=int(rng.integers(0, periods)),
                k=int(rng.integers(0, pilot_secondary[0])),
                fraction=int(rng.integers(0, 1 << 32)), carrier=int(rng.integers(0, 1 << 32)),
                cycles=int(rng.integers(-1000, 1000)), code_rate=code_rate,
                carrier_rate=int(rng.integers(-(1 << 29), 1 << 29)) & MASK32,
                n0=int(rng.integers(0, 5000)), e0=int(rng.integers(0, 1 << 31)),
                tag=number, commands=[], timed=[])


def random_command(rng, cfg, epoch):
    band = cfg["band"]
    largest = (1 << 31) if band != 1 else (1 << 30)
    epoch_chips = cfg["length"] * cfg["periods"]
    choice = rng.integers(0, 4)
    if choice == 0:
        rate_now = cfg["code_rate"]
        return (CODE_RATE, epoch, int(min(largest, rate_now * rng.uniform(0.8, 1.2))), 0)
    if choice == 1:
        return (CARRIER_RATE, epoch, int(rng.integers(-(1 << 29), 1 << 29)) & MASK32, 0)
    if choice == 2:
        # Slews of up to three epochs, or ones that leave an epoch just
        # at or just below the minimum
        if rng.random() < 0.5:
            chips = int(rng.integers(-3 * epoch_chips, 3 * epoch_chips + 1))
        else:
            left = MIN_CHIPS[band] - int(rng.integers(0, 2))
            chips = (epoch_chips - left) % epoch_chips - epoch_chips * int(rng.integers(-1, 2))
        value = chips * 256 + int(rng.integers(0, 256))
        return (SLEW, epoch, value & MASK32, 0)
    return (TAP_OFFSETS, epoch) + random_offsets(rng)


def random_offsets(rng):
    offsets = [int(v) & 0xFFFF for v in sorted(rng.integers(-2048, 2049, size=4))]
    return offsets[0] | (offsets[1] << 16), offsets[2] | (offsets[3] << 16)


def random_set(rng, memory):
    """Three random channels a sub-band. Rates, slews and offsets are queued
    at the start. Carrier rates and offsets, which move no epoch boundary,
    are pushed later for the epoch in progress or the next one, with a
    random outcome, and the STOP after them."""
    channels = {}
    lengths = {}
    for band in (0, 1, 2):
        for slot in range(3):
            number = 3 * band + slot
            cfg = random_channel(rng, band, number)
            e0 = cfg["e0"]
            for epoch in range(e0, e0 + 4):
                if rng.random() < 0.6:
                    cfg["commands"].append(random_command(rng, cfg, epoch))
            channels[number] = cfg

    # Boundaries with the commands queued at the start
    for number, cfg in channels.items():
        band = cfg["band"]
        queue = [dict(opcode=o, epoch=e, low=lo, high=hi, tag=0, outcome=APPLIED)
                 for o, e, lo, hi in cfg["commands"]]
        empty = (np.zeros(1 << 20, dtype=np.int64),) * 2 + (np.zeros(1 << 20, dtype=bool),)
        _, epochs = reference(cfg, memory, empty, 1 << 20, queue, number)
        begin = {info["epoch"]: info["begin"] for info in epochs}
        e0 = cfg["e0"]
        for epoch in (e0 + 5, e0 + 7):
            # Pushed early in the epoch, because an applied command for the
            # epoch in progress means the hardware lags by that much
            at = begin[epoch] + int(rng.integers(10, 6000))
            at = min(at, begin[epoch + 1] - 1)
            opcode = CARRIER_RATE if rng.random() < 0.5 else TAP_OFFSETS
            if opcode == TAP_OFFSETS:
                low, high = random_offsets(rng)
            else:
                low, high = int(rng.integers(-(1 << 29), 1 << 29)) & MASK32, 0
            which = "current" if rng.random() < 0.5 else "next"
            cfg["timed"].append((at, opcode, which, low, high, int(rng.integers(0, 2))))
        cfg["timed"].append((begin[e0 + 9], STOP, e0 + 12, 0, 0, None))
        end = begin[e0 + 12] + 10
        lengths[band] = max(lengths.get(band, 0), end)
    return channels, lengths


# ============================================================================
# Entry checks and the configuration check
# ============================================================================


def check_entry(model, memory):
    failures = 0
    model.kgm_chan_reset()
    model.kgm_chan_channels(16)
    memory.load(model)
    cfg = channel_set()[0]
    words = config_words(cfg)
    for word, value in enumerate(words):
        model.kgm_chan_config(3, word, value)
    bad = list(words)
    bad[1] = 300 | (1 << 16)  # epoch of 300 chips, below 512
    for word, value in enumerate(bad):
        model.kgm_chan_config(4, word, value)

    def push(channel, opcode, epoch, low=0, high=0, argument=0, tag=9):
        return model.kgm_chan_push(channel, opcode, argument, tag, epoch, low, high)

    cases = [
        ("channel above the build", push(20, START, 0), BAD_CHANNEL),
        ("unknown opcode", push(3, 9, 0), BAD_FIELD),
        ("argument on STOP", push(3, STOP, 0, argument=1), BAD_FIELD),
        ("command to an idle channel", push(3, STOP, 5), OUT_OF_ORDER),
        ("start", push(3, START, 10, low=0, high=1), APPLIED),
        ("second start", push(3, START, 10), NOT_IDLE),
        ("code rate above 0.5 chip", push(3, CODE_RATE, 12, low=(1 << 31) + 1), BAD_FIELD),
        ("tap offset 2,049", push(3, TAP_OFFSETS, 12, low=2049), BAD_FIELD),
        ("bandwidth entry 16", push(3, BANDWIDTH, 12, low=16), BAD_FIELD),
        ("loop mode 4", push(3, LOOP_MODE, 12, argument=4), BAD_FIELD),
        ("loop mode 3", push(3, LOOP_MODE, 12, argument=3), APPLIED),
        ("epoch below the previous", push(3, STOP, 11), OUT_OF_ORDER),
        ("start with a short epoch", push(4, START, 0, low=5), APPLIED),
    ]
    for name, got, want in cases:
        if got != want:
            failures += 1
            print(f"entry check '{name}': status {got}, expected {want}")
    records = pop_channel(model, 4)
    config_ok = (len(records) == 2 and records[0][0] == header(2, 0, 4) | (BAD_FIELD << 16)
                 | (START << 24) and records[1][0] == header(3, 0, 4) | (STOP_CONFIG << 16)
                 and records[1][3] == 5)
    failures += int(not config_ok)
    kinds = [r[0] >> 16 & 0xFF for r in pop_channel(model, 20)]
    failures += int(kinds != [BAD_CHANNEL])
    print(f"entry checks: {len(cases)} pushes, CONFIG stop and BAD_CHANNEL record "
          f"{'match' if failures == 0 else 'MISMATCH'}")
    model.kgm_chan_channels(128)
    return failures


# ============================================================================
# Reruns over records taken already
# ============================================================================


def check_rerun(model, memory, rng):
    """A rollback over records the caller took must remake them unchanged."""
    cfg = channel_set()[0]
    cfg.update(n0=0, e0=0, commands=[], code_rate=rate(0.45))
    samples_i = rng.integers(-7, 8, size=40000)
    samples_q = rng.integers(-7, 8, size=40000)
    buffer = (ctypes.c_uint * 16)()

    def run(commands, stop=None):
        """Takes dumps as they come and pushes each command for the epoch the
        model has begun. Returns the model errors and the dumps taken."""
        model.kgm_chan_reset()
        memory.load(model)
        for word, value in enumerate(config_words(cfg)):
            model.kgm_chan_config(0, word, value)
        model.kgm_chan_push(0, START, 0, 1, 0, 0, 0)
        taken = []
        pending = list(commands)
        stop_index = None
        for index in range(len(samples_i)):
            model.kgm_band_sample(0, index, int(samples_i[index]), int(samples_q[index]))
            while stop_index is None and model.kgm_chan_record_pop(0, buffer):
                if buffer[0] & 15 == 1:
                    last = (buffer[2] >> 24) | (buffer[3] << 8)
                    taken.append((buffer[1], last))
            if pending and taken and taken[-1][0] == pending[0][1] - 1:
                opcode, epoch, tag, applied = pending.pop(0)
                model.kgm_chan_push(0, opcode, 0, tag, epoch, rate(0.001), 0)
                model.kgm_chan_resolve(0, tag, applied)
            # The stop is heard well after its sample, as from the ring
            if stop is not None and stop_index is None and len(taken) >= stop[0]:
                stop_index = stop[1](taken)
            if stop_index is not None and index == max(stop_index, taken[-1][1]) + 3000:
                model.kgm_chan_stop(0, STOP_OVERRUN, stop_index)
        return model.kgm_chan_errors(), taken

    cases = [
        ("rate applied after the dump before its epoch was taken",
         [(CARRIER_RATE, 3, 20, 1), (CODE_RATE, 6, 21, 0)], None, 0),
        ("STOP applied after that dump was taken without FINAL",
         [(STOP, 4, 22, 1)], None, 1),
        ("overrun in the epoch after the dumps taken", [], (5, lambda t: t[-1][1] + 40), 0),
        ("overrun two epochs before the newest dump taken", [], (5, lambda t: t[-3][1] + 1), 2),
    ]
    failures = 0
    print(f"reruns: the model errors printed next are expected, "
          f"{sum(case[3] for case in cases)} in all", flush=True)
    for name, commands, stop, want in cases:
        errors, taken = run(commands, stop)
        if errors != want or len(taken) < 4:
            failures += 1
            print(f"rerun, {name}: {errors} model errors, expected {want} "
                  f"({len(taken)} dumps taken)")
    print(f"reruns over taken records: {len(cases)} cases "
          f"{'match' if failures == 0 else 'MISMATCH'}")
    model.kgm_chan_reset()
    return failures


# ============================================================================
# Prompt against double precision
# ============================================================================


def check_prompt(model, memory, rng):
    cfg = channel_set()[0]
    cfg.update(n0=0, e0=0, commands=[], taps=(-128, -64, 64, 128))
    length = 10230 * 8
    pilot, secondary = component_codes(cfg, memory, "pilot")
    n = np.arange(length, dtype=np.int64)
    phase = (cfg["chip"] << 32) + cfg["fraction"] + n * cfg["code_rate"]
    code = 1 - 2 * pilot[(phase >> 32) % cfg["length"]]
    carrier = (cfg["carrier"] + n * cfg["carrier_rate"]) % (1 << 32)
    angle = 2 * np.pi * carrier / 2.0 ** 32
    amplitude = 3.0
    noise = 1.0
    s_i = np.clip(np.round(amplitude * code * np.cos(angle) + rng.normal(0, noise, length)), -7, 7)
    s_q = np.clip(np.round(amplitude * code * np.sin(angle) + rng.normal(0, noise, length)), -7, 7)

    model.kgm_chan_reset()
    memory.load(model)
    for word, value in enumerate(config_words(cfg)):
        model.kgm_chan_config(0, word, value)
    model.kgm_chan_push(0, START, 0, 1, 0, 0, 0)
    for index in range(length):
        model.kgm_band_sample(0, index, int(s_i[index]), int(s_q[index]))

    buffer = (ctypes.c_uint * 16)()
    pi = ctypes.c_double()
    pq = ctypes.c_double()
    worst = 0.0
    epochs = 0
    while model.kgm_chan_record_pop(0, buffer):
        if buffer[0] & 15 != 1:
            continue
        value_i = ctypes.c_int32(buffer[8]).value
        value_q = ctypes.c_int32(buffer[9]).value
        model.kgm_chan_prompt_double(0, ctypes.byref(pi), ctypes.byref(pq))
        difference = 20 * math.log10(math.hypot(value_i, value_q) / math.hypot(pi.value, pq.value))
        worst = max(worst, abs(difference))
        epochs += 1
    passed = epochs > 0 and worst <= 0.1
    print(f"prompt against double precision: {epochs} epochs, largest difference "
          f"{worst:.4f} dB (limit 0.1 dB) {'ok' if passed else 'FAIL'}")
    return int(not passed)


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/chanmodel", type=pathlib.Path)
    parser.add_argument("--seed", default=1, type=int)
    parser.add_argument("--random", default=2, type=int, help="random channel sets")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    model = load_model(args.build)
    memory = CodeMemory(rng)
    # Each check starts with a model reset, which clears the error count, so
    # the errors are read after each.
    def model_errors(name):
        errors = model.kgm_chan_errors()
        if errors:
            print(f"model errors in {name}: {errors}")
        return errors

    failures = check_entry(model, memory)
    failures += model_errors("entry checks")
    failures += check_channels(model, rng, memory)
    failures += model_errors("directed channels")
    for round_number in range(args.random):
        print(f"random set {round_number + 1}")
        channels, lengths = random_set(rng, memory)
        failures += check_channels(model, rng, memory, channels, lengths)
        failures += model_errors(f"random set {round_number + 1}")
    failures += check_rerun(model, memory, rng)
    failures += check_prompt(model, memory, rng)
    failures += model_errors("prompt")
    print("PASS" if failures == 0 else f"FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
