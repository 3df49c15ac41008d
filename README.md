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
| `make coverage` | Passing unit test rows under Verilator with line and branch coverage, figures per unit against 90% and the test plan's cover points (outside CI) |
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
| Occupancy and overrun, 128 L5/E5a channels over 5 ms, no acquisition job | at most 80%, no overrun | 58.5% on each engine, no overrun | `make test` (`top_occupancy`) |
| The same with every channel in tracking mode | at most 80%, no overrun | 58.5% on each engine, no overrun | `make test` (`top_loop_occupancy`) |
| The same with back-to-back captures and searches on the L5/E5a ring | at most 80%, no overrun | 59.2% and 58.6%, no overrun | `make test` (`top_acq_occupancy`) |
| 41-bin, 16,384-point, four-block search, counted by `ACQ_CYCLES` | at least 1.8 samples a cycle | 1.952 (1,376,502 cycles) | `make test` (`top_acq_throughput`, also `acq_engine_throughput`) |
| Detection at 42 dB-Hz, 1 ms coherent, four noncoherent, 200 seeded cases on the bit-exact model (N = 4,096, four samples a chip, 21 bins of 500 Hz) | at least 95% within one sample and one bin | 200 of 200 | `make test` (`acq_model_detection`) |
| Acquisition records of searches from synthesized satellites against the model | bit-exact | bit-exact on 12 searches (L1, G1 with the mixer, 4,096-point build) | `make test` (`top_acq_search_l1`, `top_acq_search_g1`, `top_acq_search_l1_fft4096`) |
| Transforms against NumPy's FFT and the model | within the bounds of `doc/interface.rst` 10.3, and bit-exact | worst 0.275 of the RMS bound; bit-exact on 140 frames | `make test` (`acq_fft_*`, `acq_model_fft_exact*`) |
| Arctangent against double atan2 | within 2^-12 cycle | 1.239e-05 cycle (0.051 of 2^-12) | `make test` (`loop_cordic_atan`; model sweep `loop_atan_accuracy`: 1.250e-05) |
| Loop outputs, dumps and status records against the model | bit-exact | bit-exact in every top-level loop test | `make test` (`top_loop_*`) |
| Loop records of one channel | one every 32 cycles, 126 after a C/N0 window close | 32 cycles, 126 after a close (34.8 average) | `make test` (`loop_same_channel`) |
| Notch suppression of a CW jammer (unit) | at least 40 dB | 60.9 to 78.4 dB | `make test` (`mitig_notch_cw_*`) |
| Front end and mitigation against the C model | bit-exact | bit-exact | `make test` (`dfe_*`, `mitig_*`, `top_sample_*`, `top_notch_*`) |
| TIC latch, completion, event and PPS records against the model | bit-exact | bit-exact | `make test` (`top_time_*`) |
| Engine switch cost between blocks | at most 4 cycles | 3 cycles | `make test` (`corr_throughput_l8`, `corr_throughput_l4`) |
| Core clock slack, default build with every unit, by the layout estimate with clock trees (slow corner) | 0 ps or more at 575 MHz | -9 ps (765,989 cells; -130 ps with ideal clocks), on the scheduler's pick pointer to its held flags | `make synth` |
| Core clock slack, default build, netlist as written before buffering | 0 ps or more at 575 MHz | -2,505 ps, on an unbuffered read address of fan-out 35 to the inverse transform's delay RAMs | `make synth` (same run) |
| Sample-path reset and restart clears, netlist as written | 0 ps or more | +426 ps or more | `make synth` (same run) |
| Layout build after global routing, setup and hold (slow and fast corner) | 0 ps or more | +130.2 ps setup, +29.2 ps hold | `make pnr` |
| Layout build, router DRC violations | 0 | 2,306 left when detailed routing stopped, with unrouted nets | `make pnr` |
| Formal proofs at small sizes (FIFOs, handshake, command-queue links, channel pick) | every proof passes | every proof passes on this tree | `make formal` (outside CI) |

## Known issues

- Coverage and formal proofs are not run in CI yet, although every unit now
  runs at the top level. The top-level testbench does not build under
  Verilator within the time budget (its C++ compile ran past half an hour
  and 5 GB), so `make coverage` runs the unit rows only; the last run had
  14 of 16 units at or above 90% of lines and branches, with the ring and
  top measured by no unit row, and 16 of 46 cover points of the test plan
  hit. `make formal` passes every proof, but proofs of the new units (loop
  record order, accumulator banks, dump queue, event FIFO) are not in the
  tree yet, and formal stays out of CI with coverage until both fit its
  time budget.
- `make synth` of the whole top misses 575 MHz by 9 ps by the layout
  estimate with clock trees, on the scheduler's pick pointer to its held
  flags, and the netlist as written misses by 2,505 ps on the inverse
  transform's delay-RAM read address (fan-out 35, unbuffered). Other
  netlist-as-written misses: the scheduler's configuration RAM address
  -858 ps (replicated per macro group, still short), engine -264, loop
  -210, time -192, notch -101. The failing paths are to be pipelined or
  replicated in the RTL.
- `make pnr` fails on this tree. The layout build with the acquisition
  engine met setup and hold after global routing, but detailed routing
  stopped with 2,306 violations and unrouted nets, at the pin edges of the
  acquisition's 128 x 64 register-file macros beside the power straps (the
  platform's 10 um halo gave 4,052). The routed netlist's equivalence was
  therefore not checked. The equivalence job now names both resets, as the
  tool's diagnosis asked, but runs on the synthesized netlist ended
  inconclusive or ran out of memory, so no proof of equality exists for
  this tree.
- `top_acq_resets` is a known failure. Its acquisition records match the
  model, but one- and two-cycle core resets trip the DMA checker's
  `a_pointer_step` and `a_pointer_after_okay`, whose pointer flop is not
  reset, and on seed 103 the time checker's `a_record_held`. The checkers
  have not been corrected yet, so a design fault behind them is not ruled
  out.
- Design-review findings 18 and 21 are open (`doc/design_review.rst`). A
  CARRIER_RATE or CODE_RATE command on a tracking channel holds for its
  epoch only, because the loop update for the next epoch was computed
  before the command's status reached the loop. A Tong dwell lengthened by
  a slew on a minimum-length epoch is scored against the same threshold.
  Finding 16 is fixed and tested in the scheduler's unit test, with no
  top-level test yet.
- The loop's code accumulator `u` is 48 bits, so at the largest code rate
  of L1/E1 and L5/E5a (2^31) an upward DLL push wraps it, the rate clamps
  to 0 and the channel stalls. This was seen in the model and the RTL
  alike. Rates that high are far above any signal's, but the arithmetic of
  section 6.5 should saturate.
- The C/N0 estimate reads high at low C/N0 (a set 20 to 22 dB-Hz read 24 to
  30, a noise-only window 52 against 43.8 in double precision), because the
  window's shift is set by its first dump. `top_loop_pull_in` reads 57 dB-Hz
  for a set 60.
- The CORDIC of the loop engine meets 575 MHz by the layout estimate
  (+62 ps, loop alone) but misses by 68 ps in the netlist as written, on the
  fan-out of a step's direction bit. The notch datapath of one sub-band
  meets by 13 ps by the layout estimate and misses by 12 ps with ideal
  clocks. Both were synthesized alone, outside the make targets.
- The engine's epoch split costs 2 cycles, plus about 15 with a slew,
  against 1 cycle in the plan.
- Commands naming the epoch in progress or the next are nearly always LATE,
  so the APPLIED path of those near commands is rarely exercised.
- The spectrum of a code at two samples a chip and 16,384 points keeps only
  5 to 6 bits after the training frame, and detection was scored at four
  samples a chip and 4,096 points. A constant code can saturate the second
  build frame. Peaked transform outputs can saturate after a jump in level
  between frames; such frames are flagged (status 3).
- The notch lock-time bound of section 3.7 is missed in the model for
  jammers near the far side of the notch's start frequency (for example
  shift 8 and 0.49 cycle a sample: 38,129 samples against 33,136). This was
  found with the model only.
- `RING_STATUS.FULL` reads 0 while a ring is in its error state, although
  section 7.1 defines it as no record slot free. No test covers it.
- Not tested at the top: a capture OVERRUN, a direct snapshot load, a load
  meeting a running job, an aborted snapshot-from-memory job, an armed TIC
  set while the timebase is closed, an overrun in the block holding a TIC
  sample. The abort latency of a search (about N/2 cycles plus the
  pipeline) has no bound in the specification.
- The links between the scheduler and the time unit rely on timing that is
  argued from the code, not proved: a stop is reported after the channel
  leaves active, and the skip of late starters uses a ring view a few cycles
  older than the scheduler's.
- The ingest unit testbench reads two internal signals of the design.
  `top_clock_stop` allows the clock-loss interrupt up to 10 core cycles
  beyond the specified bound when timed from the last ADC edge. The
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
- The TIC latch record of the engine is still assembled from bit ranges,
  not from the package's record struct.
- `kg_cmdq.sv` holds 601 and `kg_regs.sv` 613 lines of logic, at the house
  limit of about 600.
