# Kalgoorlie-GNSS Baseband Subsystem

Kalgoorlie-GNSS is a 128-channel, dual-band, multi-constellation GNSS
baseband subsystem in SystemVerilog. It takes a complex 4-bit ADC pair
carrying L1/E1/G1 and a real 4-bit ADC carrying L5/E5a, forms three
sub-bands, correlates channels in time-multiplexed engines, closes the
tracking loops in hardware, acquires with a streaming FFT engine and writes
dump, measurement, acquisition and snapshot records to rings in system
memory over AXI4. The ports, registers, commands and record formats are
specified in `doc/interface.rst`, the design in `doc/architecture.rst`, the
review findings in `doc/design_review.rst` and the test plan in
`doc/verification.rst`.

## Block diagram

```
 adc_clk domain             core_clk domain (575 MHz)
 +-------------+  async  +-----+   +---------+   +-------+   +------------+
 | ADC capture |--FIFO-->| DFE |-->| mitig   |-->| rings |-->| engines    |
 | rx counter  |         | NCO |   | blank,  |   | 3 x   |   | 8 lanes,   |
 | AGC words   |<-hshk---| HB  |   | notches,|   | 8,192 |   | 6 taps     |
 | events, PPS |         +-----+   | requant |   +-------+   +------------+
 +-------------+                   +---------+     |   |        |     ^
        |                                          |   v        v     |
        |            +-----------+  +-------------+ |  +--------------+
        +--hshk----->| time: TIC |<-| scheduler,  |<+--| command queue|
                     | latches   |  | contexts    |    +--------------+
                     +-----------+  +-------------+
                           |          | dump queue    ^ loop stage
                           |          v               |
 +-------------+     +-----------+  +-------------+   |
 | AXI4-Lite   |---->| registers |  | loop engine |---+
 | subordinate |     | interrupts|  +-------------+
 +-------------+     +-----------+        |
                                          v
 +------------------------+   +--------------------------------------+
 | acquisition: capture,  |-->| DMA: 4 rings, code and snapshot      |--> m_axi_*
 | decimator, FFT search  |   | loads, AXI4 128-bit manager          |
 +------------------------+   +--------------------------------------+
```

## Features

The following table gives the state of each part of the block.

| Part | State |
|------|-------|
| Sample ingest: receiver count, restart handshake, clock-loss watchdog, histograms, AGC | built, unit and top-level tests |
| Front end: NCO mixers, half-band decimators to 20.46, 10.23 and 40.92 Msps | built, bit-exact against the C model in unit and top-level tests |
| Mitigation: pulse blanker, two adaptive notches per sub-band, requantizer, window statistics | built, bit-exact against the C model at the top, notches against a reference in the unit tests |
| Sample rings with per-engine copies and the end-of-block slot check | built, unit tests |
| Registers, interrupts and the software header (`rtl/include/kg_regs.h`) | built, unit and top-level tests |
| DMA: four ring writers, code-memory and snapshot loads, AXI4 manager | built, unit tests, rings, errors and loads tested at the top |
| Command queue, scheduler and context store, code memory | built, unit tests, channel tests at the top |
| Replica generator and correlator engines | built, unit tests against an independent reference, channel tests at the top against the C model |
| Loop engine: CORDIC discriminators, PLL/FLL/DLL, C/N0 and locks, bandwidth table, bump-jump, Tong search, bypass | built, unit tests against a reference, top-level tests against the C model |
| Acquisition engine: capture, mixer and decimator, snapshot transfers, radix-2^2 transforms with block floating point, spectrum cache and build, accumulation and peaks | built, transforms against NumPy and bit-exact against the model, searches at the top bit-exact against the model |
| Measurement and time: TICs and latches, event tags, PPS with quantization error | built, unit tests, top-level tests against the C model |

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

| Target | What it runs |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on every shipped build (default, 16 channels, one and four engines, four lanes, 4,096 points, and the layout build) and on unit tops |
| `make test` | Every unit and top-level test in `dv/tests.tsv`, `dv/unit/*/tests.tsv` and `dv/top/tests.tsv`, on fixed seeds with assertions on |
| `make elab` | The elaboration check for latches, combinational loops and undriven or multiply driven nets |
| `make mutants` | The joined rows of `dv/mutants/mutants.tsv`, deliberate one-line faults run on copies |
| `make coverage` | Unit rows and the short top-level rows under Verilator with line and branch coverage, figures per unit against 90% and the test plan's cover points (outside CI) |
| `make formal` | SymbiYosys proofs at small sizes (outside CI) |
| `make synth` | Synthesis of the default build at 575 MHz on the ASAP7 slow corner (outside CI) |
| `make pnr` | Synthesis, layout and equivalence of the layout build: 32 channels, one engine, 4,096 points (outside CI) |

The tools that run each step, their versions and their options are in
`tools/README.rst`. The C reference models are in `dv/model/`.

## Measured results

The figures below were measured on this tree. Each names the make target
that produced it.

| Figure | Requirement | Measured | Target that measured it |
|--------|-------------|----------|-------------------------|
| Prompt against double-precision correlation | within 0.1 dB | 0.0387 dB worst over 16 epochs | `make test` (`top_channel_prompt_accuracy`) |
| Occupancy and overrun, 128 L5/E5a channels over 5 ms, no acquisition job | at most 80%, no overrun | 58.6% on each engine, no overrun | `make test` (`top_occupancy`) |
| The same with every channel in tracking mode | at most 80%, no overrun | 58.6% on each engine, no overrun | `make test` (`top_loop_occupancy`) |
| The same with back-to-back captures and searches on the L5/E5a ring | at most 80%, no overrun | 59.3% and 58.6%, no overrun | `make test` (`top_acq_occupancy`) |
| 41-bin, 16,384-point, four-block search, counted by `ACQ_CYCLES` | at least 1.8 samples a cycle | 1.952 (1,376,551 cycles) | `make test` (`top_acq_throughput`, also `acq_engine_throughput`) |
| Detection at 42 dB-Hz, 1 ms coherent, four noncoherent, 200 seeded cases on the bit-exact model (N = 4,096, four samples a chip, 21 bins of 500 Hz) | at least 95% within one sample and one bin | 200 of 200 | `make test` (`acq_model_detection`) |
| Acquisition records of searches from synthesized satellites against the model | bit-exact | bit-exact on 12 searches (L1, G1 with the mixer, 4,096-point build) | `make test` (`top_acq_search_l1`, `top_acq_search_g1`, `top_acq_search_l1_fft4096`) |
| Transforms against NumPy's FFT and the model | within the bounds of `doc/interface.rst` 10.3, and bit-exact | worst 0.275 of the RMS bound; bit-exact on 140 frames | `make test` (`acq_fft_*`, `acq_model_fft_exact*`) |
| Arctangent against double atan2 | within 2^-12 cycle | 1.239e-05 cycle (0.051 of 2^-12) | `make test` (`loop_cordic_atan`; model sweep `loop_atan_accuracy`: 1.250e-05) |
| Loop outputs, dumps and status records against the model | bit-exact | bit-exact in every top-level loop test | `make test` (`top_loop_*`) |
| Loop records of one channel | one every 32 cycles, 127 after a C/N0 window close | 32 cycles, 127 after a close | `make test` (`loop_same_channel`) |
| Notch suppression of a CW jammer (unit) | at least 40 dB | 60.9 to 78.4 dB | `make test` (`mitig_notch_cw_*`) |
| Front end and mitigation against the C model | bit-exact | bit-exact | `make test` (`dfe_*`, `mitig_*`, `top_sample_*`, `top_notch_*`) |
| TIC latch, completion, event and PPS records against the model | bit-exact | bit-exact | `make test` (`top_time_*`) |
| Engine switch cost between blocks | at most 4 cycles | 3 cycles | `make test` (`corr_throughput_l8`, `corr_throughput_l4`) |
| Epoch split, extra engine cycles per epoch end | 1 cycle | 1 at most without a slew (0 when the end is group-aligned), 19 with a slew | `make test` (`corr_split_l8`, `corr_split_l4`, `corr_split_slew_l8`) |
| Core clock slack, default build with every unit, by the layout estimate with clock trees (slow corner) | 0 ps or more at 575 MHz | +1 ps (897,863 cells), on the loop filter's frequency sum | `make synth` |
| Core clock slack, default build, netlist as written before buffering | 0 ps or more at 575 MHz | -152 ps, on the time unit's pending-channel compare | `make synth` (same run) |
| Sample-path reset and restart clears, netlist as written | 0 ps or more | not read from this run | `make synth` |
| Layout build after global routing, setup and hold (slow and fast corner) | 0 ps or more | +62.1 ps setup, +4.4 ps hold, on this tree before the last time, replica, CORDIC, filter and peak changes | `make pnr` |
| Layout build, router DRC violations | 0 | 49 left at the end of detailed routing, on the same tree (2,306 before the pin-centring script) | `make pnr` |
| Formal proofs at small sizes (FIFOs, handshake, command-queue links, channel pick, loop record order, accumulator banks, dump queue, event FIFO) | every proof passes | every proof passed in its last run, which was before the last loop and acquisition changes; the loop proof is bounded at depth 112 | `make formal` (outside CI) |
| Line and branch coverage per unit, with the ring and top | at least 90% | every unit at or above 90% (98.3% lines, 97.6% branches overall); 3 cover points missed, 15 listed as unmet | `make coverage` (outside CI) |

## Known issues

- Coverage and formal proofs are not in CI yet, although every unit runs
  at the top level. `make coverage` now builds the top-level testbench
  (its tasks are kept out of line) and runs 11 short top rows with the unit
  rows. In its last run every unit, the ring and the top reached 90% of
  lines and branches (98.3% and 97.6% overall), but the target failed on
  three cover points of the test plan that were missed
  (`c_retire_with_entries`, `c_back_to_back`, `c_abort_search`), and 15
  cover points are listed as unmet with their reasons, 14 of them not yet
  written. That run took 40 minutes on a loaded machine, and CI with
  coverage and formal is estimated at 36 minutes on 8 cores. `make formal`
  was not rerun on this tree; the loop proof is bounded at depth 112.
- `make synth` of the whole top (897,863 cells) meets 575 MHz by 1 ps
  by the layout estimate with clock trees, on the loop filter's frequency
  sum, and the netlist as written misses by 152 ps. The worst paths as
  written are the time unit's pending-channel compare (-152 ps), the loop
  filter's aiding sum (-145) and rounding (-139), the loop's noise sum
  (-129), the CORDIC (-124), and the scheduler's dispatch and window read
  (-108, -105). Each unit synthesized alone met both measures (time +54,
  scheduler +38, notch +55, engine with replica +26 ps as written), except
  the acquisition engine (-74 ps, in the capture block counter), and the
  loop, whose last two changes were not synthesized together. Results of
  nearly the same RTL moved by up to 150 ps between runs, because synthesis
  trades spare time for area, so these margins are not stable. The reset
  and timebase-restart clears were not given registered fan-out trees.
  Unit synthesis has no make target, and the unit constraints used are not
  in the tree.
- `make pnr` does not pass on this tree. Detailed routing failed at the pin
  edges of the acquisition's 128 x 64 register-file macros, whose power
  rails end within the wide-metal spacing of the pins. A post-placement
  script (`syn/macro_pins.tcl`) now centres the pins between the tracks
  above; a detail-route-only run on the globally routed layout build then
  ended with no violation (a control run without the move left 1,324). A
  full `make pnr` with it, on this tree before the last time, replica,
  CORDIC, filter and peak changes (719,318 cells), met setup (+62.1 ps)
  and hold (+4.4 ps) after global routing, and detailed routing ended with
  49 violations (shorts and spacing, near the top-right corner of the core,
  where the macro placer put macros at the die edge). The fill step then
  stopped on a full disk, so there is no final timing report. The routed
  netlist's equivalence was not checked, and the equivalence job on the
  synthesized layout netlist gave no answer within 6 GB and 9 GB of
  memory, so no proof of equality exists for this tree. The flow writes a
  flat netlist, so the proof cannot yet be split by unit. The gate-level
  runs (one top-level test on the synthesized netlist, reset from unknown
  values) have not been run.
- The epoch split costs one cycle without a slew, but 19 with one
  (`corr_split_slew_l8`, a known failure). The cycles are spent in the
  replica window, which reloads and refills 32 chips after the boundary
  pass, and in a separate pass that advances the code by the slew's
  fraction. A second window per slot, filled at the slewed tail while the
  job is prepared, would remove them.
- A START refused by the configuration checks is compared with the TIC
  sample of the channel's previous band, because the scheduler's band
  register is written only when a channel starts. A TIC set more than 64
  cycles before such a refusal, while the START waits behind others, can
  then give a 'not latched' record where the channel was not pending, or
  none where it was. This was found by reading traces of
  `top_channel_g1_min_epoch`, and no test covers it.
- The C/N0 estimator of section 6.6 is biased away from the set value in
  double precision as well as in the hardware (`top_loop_cn0_steps` reads
  45 dB-Hz for a set 27, double precision 44.87; `top_loop_pull_in` reads
  57 for a set 60, double precision 56.66). With the shorter window shift
  the fixed-point result is within 1.69 dB of double precision over 160
  windows (`loop_cn0_low`). Saturation of the loop's frequency-rate
  accumulator `a` is reached by no test.
- The loop filter lost the carry of its code sum's low half when code,
  aiding and rounding summed past 2^26, which gave a code rate 0x400 low at
  the largest rate (3 of 600,000 random filter jobs in a comparison outside
  the test suite). The carry-split filter keeps it, but no directed test
  covers the case.
- Commands naming the epoch after the one in progress are always LATE,
  because the commands of epoch x are staged when the channel begins x - 1,
  as section 5.3 allows. Commands two epochs ahead come back APPLIED
  (`top_channel_near_commands`), which reads `CH_EPOCH` while the channels
  are stalled to know the epoch in progress.
- The spectrum of a code at two samples a chip and 16,384 points keeps only
  5 to 6 bits after the training frame, and detection was scored at four
  samples a chip and 4,096 points. A constant code can saturate the second
  build frame. Peaked transform outputs can saturate after a jump in level
  between frames; such frames are flagged (status 3).
- The notch lock-time bound of section 3.7 is missed in the model for
  jammers near the far side of the notch's start frequency (for example
  shift 8 and 0.49 cycle a sample: 38,129 samples against 33,136). This was
  found with the model only.
- A capture ending OVERRUN is not tested at the top, because nothing at the
  ports can stall a capture (only `acq_overrun` covers it). The abort
  latency of a search (about N/2 cycles plus the pipeline) has no bound in
  the specification. In `top_time_tic_overrun`, the time model does not
  compare the latch fields of a channel that writes a latch record but
  stops before its TIC sample in the same block.
- The links between the scheduler and the time unit are checked by the
  assertions `a_pending_active` and `a_skip_after_block` in simulation only,
  not proved, and the skip of a late starter was seen once in the top tests.
  A refused START leaves active one cycle before its stop is applied.
- Several values of the engine's job (the TIC test, sample indices, the
  slot-check limit) are registered during job preparation and must settle
  before the window fill ends, which is argued from the design and checked
  by no assertion. The acquisition decimator's sign test relies on a value
  range argued in a comment, not proved. The scheduler's side reads of the
  channel window are now granted a cycle later and block picks for two
  cycles.
- The replica generator has no checker module, so the new one-hot read
  select is not checked against its read index, and its retiming was
  checked by the tests only, not by an equivalence run against the previous
  RTL. A shift of a one-bit value by the slot number into the per-slot
  strobe register gave wrong results in the simulator and was written as a
  loop instead; the cause was not found.
- The acquisition's per-group RAM access logic is written out in the
  accumulator, cache and snapshot files alike, where one shared module
  would serve.
- The ingest and engine unit testbenches read internal signals of the
  design. `top_clock_stop` allows the clock-loss interrupt up to 10 core
  cycles beyond the specified bound when timed from the last ADC edge. The
  end-of-block slot check of the rings cannot see a timebase restart during
  a read, and relies on every restart stopping every channel. The command
  queue's formal proof covers its list logic at 4 and 8 entries only.
- Two waivers of the mutant table are used (m006, m015), argued from the
  code and not proved by an equivalence tool. Row m005 faults a checker
  line, because it was drawn before the draw left checkers out.
- The duplicate-block report finds testbench code that repeats RTL, among
  others the scheduler testbench's merge reference beside
  `kg_sched_merge.sv` and the acquisition control testbench beside
  `kg_acq.sv`. Where a reference repeats the design it is not independent,
  and those checks are weaker than they look.
- `kg_cmdq.sv` holds 601 and `kg_regs.sv` 613 lines of logic, at the house
  limit of about 600.
