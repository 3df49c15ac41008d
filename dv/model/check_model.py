#!/usr/bin/env python3
# ============================================================================
# check_model.py : NumPy cross-check of the sample path model
# ============================================================================

import argparse
import ctypes
import pathlib
import subprocess
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent

HALF_BAND = np.array([3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3], dtype=np.int64)
STAGES = {0: 2, 1: 3, 2: 1}
BAND_NAMES = {0: "L1", 1: "G1", 2: "L5"}

# ============================================================================
# C model through ctypes
# ============================================================================


def load_model(build):
    build.mkdir(parents=True, exist_ok=True)
    library = build / "libkg_model.so"
    sources = [HERE / "kg_model.c", HERE / "kg_signal.c"]
    subprocess.run(
        ["cc", "-std=c11", "-O2", "-Wall", "-Wextra", "-fPIC", "-shared",
         "-o", str(library)] + [str(s) for s in sources] + ["-lm"],
        check=True)
    model = ctypes.CDLL(str(library))
    u64 = ctypes.c_ulonglong
    u8 = ctypes.c_ubyte
    model.kgm_fe_restart.argtypes = [u64, ctypes.c_uint, ctypes.c_uint, ctypes.c_uint]
    model.kgm_fe_push.argtypes = [u64, u8, u8, u8]
    model.kgm_fe_push.restype = ctypes.c_int
    model.kgm_fe_output.argtypes = [ctypes.c_int, ctypes.POINTER(u64),
                                    ctypes.POINTER(ctypes.c_short),
                                    ctypes.POINTER(ctypes.c_short)]
    model.kgm_mit_config.argtypes = [ctypes.c_int] * 8
    model.kgm_mit_push.argtypes = [ctypes.c_int, u64, ctypes.c_short, ctypes.c_short,
                                   ctypes.POINTER(ctypes.c_byte),
                                   ctypes.POINTER(ctypes.c_byte),
                                   ctypes.POINTER(ctypes.c_byte)]
    model.kgm_mit_push.restype = ctypes.c_int
    model.kgm_mit_window.argtypes = [ctypes.c_int, ctypes.POINTER(ctypes.c_uint),
                                     ctypes.POINTER(ctypes.c_uint),
                                     ctypes.POINTER(ctypes.c_int),
                                     ctypes.POINTER(ctypes.c_int)]
    model.kgm_hist_push.argtypes = [u64, u8, u8, u8]
    model.kgm_hist_push.restype = ctypes.c_int
    model.kgm_hist_restart.argtypes = [u64]
    model.kgm_hist_bin.restype = ctypes.c_uint
    model.kgm_agc_config.argtypes = [ctypes.c_int] * 6
    model.kgm_sig_init.argtypes = [u64]
    model.kgm_sig_noise.argtypes = [ctypes.c_int, ctypes.c_double]
    model.kgm_sig_add_sat.argtypes = [ctypes.c_int] + [ctypes.c_double] * 7 + [ctypes.c_int]
    model.kgm_sig_next.argtypes = [ctypes.POINTER(u8)] * 3
    model.kgm_sig_sat_lfsr.argtypes = [ctypes.c_int] * 3 + [ctypes.c_uint] * 6 + [ctypes.c_int]
    model.kgm_sig_sat_secondary.argtypes = [ctypes.c_int] * 3 + [u64] * 2
    model.kgm_sig_add_jammer.argtypes = [ctypes.c_int] * 2 + [ctypes.c_double] * 2 + \
        [ctypes.c_int] * 3
    return model


# ============================================================================
# Front end in NumPy
# ============================================================================


def half_band_stage(stream, stage, c0):
    # stream[j] is the input at count j * 2^(stage-1)
    step = 1 << (stage - 1)
    counts = np.arange(len(stream), dtype=np.int64) * step
    full = np.convolve(stream, HALF_BAND)[:len(stream)]
    out = np.clip((full + 256) >> 9, -8192, 8191)
    keep = (counts % (2 * step)) == 0
    out = np.where(counts >= c0, out, 0)
    return out[keep]


def front_end(codes_i, codes_q, codes_l5, c0, nco):
    k = np.arange(64)
    cos_table = np.round(127 * np.cos(2 * np.pi * k / 64)).astype(np.int64)
    sin_table = np.round(127 * np.sin(2 * np.pi * k / 64)).astype(np.int64)
    counts = np.arange(len(codes_i), dtype=np.uint64)
    x_i = 2 * codes_i.astype(np.int64) - 15
    x_q = 2 * codes_q.astype(np.int64) - 15
    x_l5 = 2 * codes_l5.astype(np.int64) - 15
    results = {}
    for band in (0, 1, 2):
        elapsed = (counts - np.uint64(c0)) & np.uint64(0xFFFFFFFF)
        phase = (elapsed * np.uint64(nco[band])) & np.uint64(0xFFFFFFFF)
        top = (phase >> np.uint64(26)).astype(np.int64)
        c = cos_table[top]
        s = sin_table[top]
        if band == 2:
            m_i = x_l5 * c
            m_q = -x_l5 * s
        else:
            m_i = x_i * c + x_q * s
            m_q = x_q * c - x_i * s
        valid = counts.astype(np.int64) >= c0
        m_i = np.where(valid, m_i, 0)
        m_q = np.where(valid, m_q, 0)
        assert np.all(np.abs(m_i) < 4096) and np.all(np.abs(m_q) < 4096)
        for stage in range(1, STAGES[band] + 1):
            m_i = half_band_stage(m_i, stage, c0)
            m_q = half_band_stage(m_q, stage, c0)
        factor = 1 << STAGES[band]
        index = np.arange(len(m_i), dtype=np.int64)
        first = -(-c0 // factor)
        results[band] = (index[first:], m_i[first:], m_q[first:])
    return results


def check_front_end(model, rng, length):
    c0 = int(rng.integers(0, 200))
    nco = [int(x) for x in rng.integers(0, 1 << 32, size=3, dtype=np.uint64)]
    codes_i = rng.integers(0, 16, size=length).astype(np.uint8)
    codes_q = rng.integers(0, 16, size=length).astype(np.uint8)
    codes_l5 = rng.integers(0, 16, size=length).astype(np.uint8)
    # A run of full-scale codes drives the filters to their largest values
    run = slice(length // 2, length // 2 + 200)
    codes_i[run] = 15
    codes_q[run] = 0
    codes_l5[run] = np.tile([15, 15, 0, 0], 50)
    expected = front_end(codes_i, codes_q, codes_l5, c0, nco)

    model.kgm_fe_restart(c0, nco[0], nco[1], nco[2])
    got = {0: [], 1: [], 2: []}
    index = ctypes.c_ulonglong()
    out_i = ctypes.c_short()
    out_q = ctypes.c_short()
    for count in range(c0, length):
        mask = model.kgm_fe_push(count, int(codes_i[count]), int(codes_q[count]),
                                 int(codes_l5[count]))
        for band in (0, 1, 2):
            if mask & (1 << band):
                model.kgm_fe_output(band, ctypes.byref(index), ctypes.byref(out_i),
                                    ctypes.byref(out_q))
                got[band].append((index.value, out_i.value, out_q.value))

    failures = 0
    for band in (0, 1, 2):
        want = np.stack(expected[band], axis=1)
        have = np.array(got[band], dtype=np.int64).reshape(-1, 3)
        if want.shape != have.shape or not np.array_equal(want, have):
            failures += 1
            print(f"front end {BAND_NAMES[band]}: MISMATCH (c0 {c0}, "
                  f"nco {nco[band]:#010x}, {len(have)} against {len(want)} samples)")
        else:
            peak = int(np.max(np.abs(want[:, 1:])))
            print(f"front end {BAND_NAMES[band]}: {len(have)} samples match "
                  f"(c0 {c0}, nco {nco[band]:#010x}, largest |value| {peak})")
    return failures


# ============================================================================
# Mitigation in Python
# ============================================================================


def mitigation(samples, first_index, cfg):
    enable, threshold, hold_len, adaptive, scale0, low, high = cfg
    scale = scale0
    hold = 0
    outputs = []
    windows = []
    power_in = power_out = blanked_count = big = 0
    for offset, (i, q) in enumerate(samples):
        index = first_index + offset
        a = max(abs(i), abs(q)) + (min(abs(i), abs(q)) >> 1)
        exceeds = a > threshold
        blank = bool(enable) and (exceeds or hold > 0)
        if enable:
            hold = hold_len if exceeds else max(0, hold - 1)
        if blank:
            s_i = s_q = 0
        else:
            s_i = max(-7, min(7, (i * scale + 4096) >> 13))
            s_q = max(-7, min(7, (q * scale + 4096) >> 13))
        outputs.append((s_i, s_q, int(blank)))
        power_in += i * i + q * q
        power_out += s_i * s_i + s_q * s_q
        blanked_count += int(blank)
        big += (abs(s_i) >= 5) + (abs(s_q) >= 5)
        if index % 1024 == 1023:
            windows.append((power_in >> 10, power_out, blanked_count, scale))
            if adaptive:
                step = (scale >> 4) | 1
                if big > high:
                    scale = max(1, scale - step)
                elif big < low:
                    scale = min(4095, scale + step)
            power_in = power_out = blanked_count = big = 0
    return outputs, windows


def check_mitigation(model, rng, length):
    failures = 0
    model.kgm_mit_restart()
    streams = {}
    for band in (0, 1, 2):
        sigma = float(rng.uniform(300, 2500))
        cfg = (int(band != 2 or rng.integers(0, 2)), int(sigma * rng.uniform(2.5, 5.0)),
               int(rng.integers(0, 40)), int(band != 1), int(rng.integers(200, 4096)),
               int(rng.integers(0, 200)), int(rng.integers(200, 600)))
        first = int(rng.integers(0, 5000))
        values = np.clip(np.round(rng.normal(0, sigma, size=(length, 2))), -8192, 8191)
        for start in rng.integers(0, length - 50, size=length // 400):
            values[start:start + int(rng.integers(1, 30))] = rng.integers(
                -8192, 8192, size=2)
        values = values.astype(np.int64)
        model.kgm_mit_config(band, *cfg)
        streams[band] = (cfg, first, [(int(a), int(b)) for a, b in values])

    i4 = ctypes.c_byte()
    q4 = ctypes.c_byte()
    blanked = ctypes.c_byte()
    power_in = ctypes.c_uint()
    power_out = ctypes.c_uint()
    blank_count = ctypes.c_int()
    scale = ctypes.c_int()
    for band in (0, 1, 2):
        cfg, first, samples = streams[band]
        want_out, want_windows = mitigation(samples, first, cfg)
        have_out = []
        have_windows = []
        for offset, (i, q) in enumerate(samples):
            closed = model.kgm_mit_push(band, first + offset, i, q, ctypes.byref(i4),
                                        ctypes.byref(q4), ctypes.byref(blanked))
            have_out.append((i4.value, q4.value, blanked.value))
            if closed:
                model.kgm_mit_window(band, ctypes.byref(power_in), ctypes.byref(power_out),
                                     ctypes.byref(blank_count), ctypes.byref(scale))
                have_windows.append((power_in.value, power_out.value, blank_count.value,
                                     scale.value))
        blanks = sum(o[2] for o in want_out)
        if have_out != want_out or have_windows != want_windows:
            failures += 1
            print(f"mitigation {BAND_NAMES[band]}: MISMATCH")
        else:
            scales = sorted({w[3] for w in want_windows})
            print(f"mitigation {BAND_NAMES[band]}: {len(samples)} samples and "
                  f"{len(want_windows)} windows match ({blanks} blanked, "
                  f"scales {scales[0]} to {scales[-1]})")
    return failures


# ============================================================================
# Histograms and AGC in NumPy
# ============================================================================


def check_histograms(model, rng):
    failures = 0
    log2 = 10
    size = 1 << log2
    c0 = int(rng.integers(1, size))
    windows = 12
    length = size * windows
    codes = np.clip(np.round(rng.normal(7.5, 3.0, size=(length, 3))), 0, 15).astype(np.uint8)
    low, high, step = 8000, 12000, 3
    model.kgm_hist_config(log2)
    model.kgm_hist_restart(c0)
    model.kgm_agc_reset()
    model.kgm_agc_config(0, 1, 0, low, high, step)
    model.kgm_agc_config(1, 1, 0, low, high, step)
    gains = [128, 128]
    reported = 0
    for count in range(length):
        done = model.kgm_hist_push(count, *(int(c) for c in codes[count]))
        if count % size != size - 1:
            if done:
                failures += 1
            continue
        start = count - size + 1
        if start < c0:
            failures += int(done != 0)
            continue
        reported += 1
        window = codes[start:count + 1]
        for converter in range(3):
            want = np.bincount(window[:, converter], minlength=16)
            have = [model.kgm_hist_bin(converter, b) for b in range(16)]
            failures += int(list(want) != have)
        outer = lambda column: int(np.sum((column <= 3) | (column >= 12)))
        for path, (o, n) in enumerate(((outer(window[:, 0]) + outer(window[:, 1]), 2 * size),
                                       (outer(window[:, 2]), size))):
            if o * 65536 > high * n:
                gains[path] = max(0, gains[path] - step)
            elif o * 65536 < low * n:
                gains[path] = min(255, gains[path] + step)
            failures += int(model.kgm_agc_gain(path) != gains[path])
    print(f"histograms: {reported} windows "
          f"{'match' if failures == 0 else 'MISMATCH'} (c0 {c0}, final gains {gains})")
    return failures


# ============================================================================
# Signal synthesis against a double-precision correlator
# ============================================================================

FS = 81.84e6
SIGNAL_CASES = [
    # path, IF, Doppler, RF, chip rate, length, modulation, pilot, C/N0, loss
    (0, 2.0e6, 1500.0, 1575.42e6, 1.023e6, 1023, 0, False, 55.0, 0.0),
    (0, -1.5e6, -2200.0, 1575.42e6, 1.023e6, 4092, 1, True, 55.0, 3.0103),
    (0, 0.5e6, 800.0, 1575.42e6, 1.023e6, 4092, 2, True, 55.0, 3.0103),
    (1, 10.0e6, -900.0, 1176.45e6, 10.23e6, 10230, 0, False, 55.0, 0.0),
]


def replica(chips, phase, modulation, component):
    length = len(chips)
    whole = np.floor(phase)
    value = 1.0 - 2.0 * chips[(whole % length).astype(np.int64)]
    fraction = phase - whole
    boc11 = np.where(fraction < 0.5, 1.0, -1.0)
    boc61 = np.where((np.floor(fraction * 12).astype(np.int64) & 1) == 0, 1.0, -1.0)
    if modulation == 1:
        return value * boc11
    if modulation == 2:
        alpha = np.sqrt(10 / 11)
        beta = np.sqrt(1 / 11)
        sign = 1.0 if component == 0 else -1.0
        return value * (alpha * boc11 + sign * beta * boc61)
    return value


def check_signal(model, rng, blocks=10):
    failures = 0
    block = int(FS * 0.5e-3)
    u8 = ctypes.c_ubyte
    code_i, code_q, code_l5 = u8(), u8(), u8()
    for case in SIGNAL_CASES:
        path, if_hz, doppler, rf, chip_hz, length, modulation, pilot, cn0, loss = case
        delay = float(rng.uniform(0, length))
        model.kgm_sig_init(int(rng.integers(1, 1 << 62)))
        sat = model.kgm_sig_add_sat(path, if_hz, doppler, 0.0, rf, chip_hz, delay, cn0,
                                    modulation)
        model.kgm_sig_sat_memory_code(sat, 0, length)
        model.kgm_sig_sat_data(sat, 0)
        if pilot:
            model.kgm_sig_sat_memory_code(sat, 1, length)
        component = 1 if modulation == 2 and pilot else 0
        chips = np.array([model.kgm_sig_sat_chip(sat, component, k) for k in range(length)],
                         dtype=np.float64)

        total = block * blocks
        samples = np.empty((total, 3), dtype=np.int64)
        for n in range(total):
            model.kgm_sig_next(ctypes.byref(code_i), ctypes.byref(code_q), ctypes.byref(code_l5))
            samples[n] = (code_i.value, code_q.value, code_l5.value)
        levels = 2 * samples - 15
        if path == 0:
            x = levels[:, 0] + 1j * levels[:, 1]
        else:
            x = levels[:, 2].astype(np.complex128)

        t = np.arange(total) / FS
        phase = delay + chip_hz * (t + doppler * t / rf)
        wipe = x * np.exp(-2j * np.pi * (if_hz + doppler) * t)
        local = replica(chips, phase, modulation, component)
        starts = np.arange(0, total, block)
        signal = np.abs(np.add.reduceat(wipe * local, starts)) ** 2
        # The noise of a block sum is the sum of the sample powers, because the
        # signal is far below the noise at the ADC.
        variance = float(np.mean(np.add.reduceat(np.abs(x * local) ** 2, starts)))
        estimate = 10 * np.log10((np.mean(signal) - variance) / variance / (block / FS))
        error = estimate - (cn0 - loss)
        ok = abs(error) < 1.0
        failures += int(not ok)
        print(f"signal path {path} modulation {modulation} pilot {int(pilot)}: "
              f"C/N0 {estimate:.2f} dB-Hz for {cn0 - loss:.2f} expected "
              f"({'ok' if ok else 'MISMATCH'})")
    return failures


def lfsr_code(feedbacks, outputs, inits, length):
    states = list(inits)
    chips = []
    for _ in range(length):
        chips.append((bin(states[0] & outputs[0]).count("1")
                      + bin(states[1] & outputs[1]).count("1")) & 1)
        for r in range(2):
            feedback = bin(states[r] & feedbacks[r]).count("1") & 1
            states[r] = ((states[r] << 1) | feedback) & 0x3FFF
    return chips


def check_codes_and_seed(model, rng):
    failures = 0
    u32 = ctypes.c_uint
    model.kgm_sig_init(5)
    sat = model.kgm_sig_add_sat(0, 1e6, 0.0, 0.0, 1575.42e6, 1.023e6, 0.0, 45.0, 0)
    # GPS C/A PRN 1 starts with the chips 1100100000 (octal 1440)
    model.kgm_sig_sat_lfsr(sat, 1, 10, 0x204, 0x200, 0x3FF, 0x3A6, 0x22, 0x3FF, 1023)
    failures += int([model.kgm_sig_sat_chip(sat, 1, k) for k in range(10)]
                    != [1, 1, 0, 0, 1, 0, 0, 0, 0, 0])
    for stages, length in ((10, 1023), (14, 16383), (7, 100)):
        model.kgm_sig_sat_lfsr(sat, 1, stages, 0, 0, 0, 0, 0, 0, length)
        words = [u32() for _ in range(6)]
        model.kgm_sig_sat_lfsr_get(sat, 1, *(ctypes.byref(v) for v in words))
        feedback1, output1, init1, feedback2, output2, init2 = (v.value for v in words)
        want = lfsr_code((feedback1, feedback2), (output1, output2), (init1, init2), length)
        have = [model.kgm_sig_sat_chip(sat, 1, k) for k in range(length)]
        failures += int(want != have)
    print(f"LFSR codes: {'match' if failures == 0 else 'MISMATCH'}")

    runs = []
    for _ in range(2):
        model.kgm_sig_init(99)
        sat = model.kgm_sig_add_sat(1, 9e6, 100.0, 5.0, 1176.45e6, 10.23e6, 3.5, 40.0, 0)
        model.kgm_sig_sat_secondary(sat, 0, 10, 0x2B5, 0)
        model.kgm_sig_add_jammer(0, 2, 0.0, 20.0, 1000, 50, 7)
        model.kgm_sig_add_jammer(1, 1, 3e6, 10.0, 777, 100, 0)
        codes = [ctypes.c_ubyte() for _ in range(3)]
        run = []
        for _ in range(5000):
            model.kgm_sig_next(*(ctypes.byref(c) for c in codes))
            run.append(tuple(c.value for c in codes))
        runs.append(run)
    same = runs[0] == runs[1]
    l1_pulse = [max(abs(2 * c[0] - 15), abs(2 * c[1] - 15)) for n, c in enumerate(runs[0])
                if (n - 7) % 1000 < 50]
    l1_quiet = [max(abs(2 * c[0] - 15), abs(2 * c[1] - 15)) for n, c in enumerate(runs[0])
                if (n - 7) % 1000 >= 50]
    pulsed = np.mean(l1_pulse) > 2 * np.mean(l1_quiet)
    failures += int(not same) + int(not pulsed)
    print(f"seeded repeat: {'same' if same else 'DIFFERENT'}, pulsed noise "
          f"{np.mean(l1_pulse):.1f} against {np.mean(l1_quiet):.1f} levels "
          f"({'ok' if pulsed else 'MISMATCH'})")
    return failures


# ============================================================================
# Main
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/model", type=pathlib.Path)
    parser.add_argument("--seed", default=1, type=int)
    parser.add_argument("--length", default=60000, type=int)
    parser.add_argument("--skip-signal", action="store_true")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    model = load_model(args.build)
    failures = check_front_end(model, rng, args.length)
    failures += check_mitigation(model, rng, args.length // 4)
    failures += check_histograms(model, rng)
    failures += check_codes_and_seed(model, rng)
    if not args.skip_signal:
        failures += check_signal(model, rng)
    print("PASS" if failures == 0 else f"FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
