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
make ci
```

It runs `make lint test elab coverage mutants`, with `make formal` on two
jobs beside them, and fails if any of them fails.

| Target | What it runs |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on every shipped build (default, 16 channels, one and four engines, four lanes, 4,096 points, and the layout build) and on unit tops |
| `make test` | Every unit and top-level test in `dv/tests.tsv`, `dv/unit/*/tests.tsv` and `dv/top/tests.tsv`, on fixed seeds with assertions on |
| `make elab` | The elaboration check for latches, combinational loops and undriven or multiply driven nets |
| `make mutants` | The joined rows of `dv/mutants/mutants.tsv`, deliberate one-line faults run on copies |
| `make coverage` | Unit rows and the short top-level rows under Verilator with line and branch coverage, figures per unit against 90% and the test plan's cover points |
| `make formal` | SymbiYosys proofs at small sizes |
| `make synth` | Synthesis of the default build at 575 MHz on the ASAP7 slow corner (outside CI) |
| `make pnr` | Synthesis, layout and equivalence of every unit of the layout build (32 channels, one engine, 4,096 points), unit by unit (outside CI) |

The tools that run each step, their versions and their options are in
`tools/README.rst`. The C reference models are in `dv/model/`.

## Measured results

The figures below were measured on this tree. Each names the make target
that produced it.

| Figure | Requirement | Measured | Target that measured it |
|--------|-------------|----------|-------------------------|
| Prompt against double-precision correlation | within 0.1 dB | 0.0349 dB worst over 17 epochs | `make test` (`top_channel_prompt_accuracy`) |
| Occupancy and overrun, 128 L5/E5a channels over 5 ms, no acquisition job | at most 80%, no overrun | 58.6% on each engine, no overrun | `make test` (`top_occupancy`) |
| Occupancy with 1,024-sample epochs that all end on a block's last sample (run B), against the same channels with every epoch ending mid-block (run A), over three blocks | at most 80%, no overrun, and at most one engine cycle more per epoch end than run A | 128 channels: run B 59.4% on each engine (run A 59.0% and 58.9%), 0.98 cycles more per epoch end, no overrun. 32 channels, one engine: 29.9% against 29.7%, 0.99 cycles. With captures on the L5/E5a ring: 59.9% and 59.4% against 59.8% and 59.0%, 0.61 cycles over both engines | `make test` (`top_occupancy_aligned`, `top_occupancy_aligned_layout`, `top_occupancy_aligned_acq`) |
| The same with every channel in tracking mode | at most 80%, no overrun | 58.7% on each engine, no overrun | `make test` (`top_loop_occupancy`) |
| The same with back-to-back captures and searches on the L5/E5a ring | at most 80%, no overrun | 59.3% and 58.7%, no overrun | `make test` (`top_acq_occupancy`) |
| 41-bin, 16,384-point, four-block search, counted by `ACQ_CYCLES` | at least 1.8 samples a cycle | 1.952 (1,376,566 cycles) | `make test` (`top_acq_throughput`, also `acq_engine_throughput`) |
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
| Epoch split, extra engine cycles per epoch end | 1 cycle | 1 at most with or without a slew, memory codes on a primary code wrap included (0 without a slew when the end is group-aligned), and 1 for an end on a block's last sample with one job per block | `make test` (`corr_block_cost_l8`, `corr_block_cost_l4`, `corr_split_l8`, `corr_split_l4`, `corr_split_slew_l8`, `corr_split_slew_l4`, `corr_split_slew_fast_l8`, `corr_split_slew_memory_l8`, `corr_split_memory_l8`, `corr_split_slew_memory_l4`, `corr_split_memory_latency_l8`) |
| Core clock slack, default build with every unit, by the layout estimate with clock trees (slow corner) | 0 ps or more at 575 MHz | +161 ps (992,121 cells): +11 ps beyond the 150 ps setup margin of the constraints, from the MAC's stage I into the engine's record queue | `make synth` |
| Core clock slack, default build, netlist as written before buffering | 0 ps or more at 575 MHz | +40.1 ps, that is -109.9 ps against the period less the 150 ps setup margin, from the core reset port into the scheduler's pick-stage band register | `make synth` (same run) |
| Synthesized netlist of the layout build from unknown values: one top-level test, control outputs known after reset, command pushes after reset | pass | pass (783,263 cells) | `make gates` |
| Layout build, unit by unit: nets routed, router DRC violations, setup and hold slack at the slow and fast corner, routed netlist against the RTL | every net routed, 0 violations, 0 ps or more, equivalent | 26 of 26 units pass (table below) | `make pnr` |
| Formal proofs at small sizes (FIFOs, handshake, command-queue links, channel pick, loop record order, accumulator banks, dump queue, event FIFO) | every proof passes | 22 tasks passed; the loop proof is bounded at depth 112 | `make formal` |
| Line and branch coverage per unit, with the ring and top | at least 90% | every unit at or above 90% (98.0% lines, 97.8% branches overall); 54 of 54 cover points hit | `make coverage` |

`make pnr` takes the layout build unit by unit. Each unit is synthesized
alone against `syn/unit.sdc` and laid out from `syn/config.mk`, and its
routed netlist is compared with its RTL. The whole build (719,318 cells)
was too large for one equivalence job. The acquisition engine (309,249
cells whole) is taken as its sub-units, its clear tree (`kg_clear_tree`,
26 copies) and `kg_acq_glue`, which holds the rest of its own logic. The
top's own logic is `kg_load_select`, and the rest of `kg_acq` and `kg_top`
is wiring. The two transforms are compared with a 10 GB budget
(`tools/README.rst`). Every input port of a unit is driven by a
`BUFx2_ASAP7_75t_R` and every output port carries 4 fF, in `syn/unit.sdc`
as in `syn/constraints.sdc`. The runs gave the results in the following
table, with slack in picoseconds. Each unit was run in one of several
checkouts taken during this tree's work, and the synthesized files of every
unit are the same in that checkout as in this tree. The engine and the
scheduler were laid out again after the mends of the block-end epoch and of
the start lag, and the loop and the mitigation after the timing changes of
their multipliers and the notch products. The command queue was laid out after
the mend of the idle channel after its stop record. The other 21 units were
not laid out again, because none of their RTL changed apart from a new
signal in the stage interface (`kg_if_stage`), which they do not use. The scheduler is
repaired for hold with a margin of 15 ps, after a run without it missed
hold by 2.2 ps at the fast corner.

| Unit | Cells | Setup, slow | Setup, fast | Hold, slow | Hold, fast | DRC | Routed netlist against the RTL | Result |
|------|------:|------:|------:|------:|------:|----:|------|------|
| `kg_ingest` | 15,207 | +384.7 | +797.9 | +40.7 | +29.7 | 0 | equivalent | pass |
| `kg_dfe` | 14,495 | +381.4 | +847.4 | +47.4 | +22.0 | 0 | equivalent | pass |
| `kg_mitig` | 63,505 | +279.5 | +434.2 | +45.9 | +18.8 | 0 | equivalent | pass |
| `kg_ring` | 3,618 | +514.6 | +565.7 | +39.7 | +18.0 | 0 | equivalent | pass |
| `kg_regs` | 32,819 | +573.0 | +796.3 | +43.5 | +12.2 | 0 | equivalent | pass |
| `kg_dma` | 23,161 | +209.0 | +420.9 | +14.5 | +15.9 | 0 | equivalent | pass |
| `kg_cmdq` | 28,589 | +268.7 | +741.5 | +64.4 | +20.7 | 0 | equivalent | pass |
| `kg_sched` | 77,442 | +35.0 | +299.2 | +42.9 | +13.5 | 0 | equivalent | pass |
| `kg_loop` | 58,748 | +135.0 | +365.7 | +30.0 | +14.9 | 0 | equivalent | pass |
| `kg_codemem` | 2,458 | +271.6 | +434.6 | +63.4 | +16.6 | 0 | equivalent | pass |
| `kg_corr` | 122,881 | +202.1 | +419.2 | +28.8 | +18.8 | 0 | equivalent | pass |
| `kg_acq_glue` | 1,670 | +422.8 | +554.9 | +69.1 | +46.8 | 0 | equivalent | pass |
| `kg_clear_tree` (26 copies) | 52 | +1,058.8 | +1,152.7 | +54.5 | +55.3 | 0 | equivalent | pass |
| `kg_acq_control_path` | 13,108 | +351.0 | +478.7 | +22.2 | +15.7 | 0 | equivalent | pass |
| `kg_acq_cache` | 3,931 | +143.9 | +397.1 | +38.1 | +13.8 | 0 | equivalent | pass |
| `kg_acq_doppler` | 1,946 | +741.4 | +1,046.6 | +20.2 | +24.1 | 0 | equivalent | pass |
| `kg_acq_replica` | 4,121 | +261.4 | +722.3 | +25.3 | +26.0 | 0 | equivalent | pass |
| `kg_acq_fft_forward` | 135,489 | +390.5 | +773.3 | +37.5 | +13.7 | 0 | equivalent | pass |
| `kg_acq_spectrum` | 4,382 | +129.4 | +389.1 | +12.9 | +22.3 | 0 | equivalent | pass |
| `kg_acq_spectrum_build` | 3,382 | +370.9 | +778.0 | +3.3 | +20.8 | 0 | equivalent | pass |
| `kg_acq_fft_inverse` | 135,789 | +419.9 | +745.5 | +40.1 | +14.1 | 0 | equivalent | pass |
| `kg_acq_power` | 3,957 | +555.8 | +1,126.5 | +7.9 | +23.6 | 0 | equivalent | pass |
| `kg_acq_accum` | 5,707 | +374.7 | +496.1 | +25.6 | +12.9 | 0 | equivalent | pass |
| `kg_acq_peak` | 7,840 | +270.6 | +471.8 | +26.7 | +22.5 | 0 | equivalent | pass |
| `kg_time` | 25,869 | +235.3 | +652.3 | +22.9 | +16.8 | 0 | equivalent | pass |
| `kg_load_select` | 70 | +487.3 | +593.4 | +171.4 | +122.6 | 0 | equivalent | pass |

## Known issues

- A START job whose start epoch ends on the last sample of its block stops
  before that sample, and a second job on the same block closes the epoch,
  because the START job carries only the start epoch's stage. Every later
  block of a channel is read by one job (`sched_block_epochs*`,
  `corr_block_run_*`). The deferred report of a stage applied at a block
  end is sent when the channel's next block is complete, so aligned
  channels wait for one command-queue answer per block before their
  dispatch. `top_occupancy_aligned` shows no engine cost from it, but the
  answer rate of the queue was not measured alone, and the per-engine check
  of that row takes the epoch ends as split evenly between the engines.
- Slews staged for one epoch on every channel are positioned one after
  another, up to about 1,024 cycles each, so 128 L5/E5a channels with
  16,383-chip codes slewed at one epoch can take longer than the ring's
  intact window. This was worked out by hand and not run.
- The command queue takes a channel as idle two cycles after the
  scheduler queues its stop record, so a push in those two cycles still
  finds it active. Firmware cannot have read the record by then, because
  the record must first be written to the dump ring in memory. This was
  reasoned, not tested.
- The testbench's `stop_channels` waits for a stop record for four of the
  channel's shortest epochs and 8,192 samples, unless the test states the
  channel's longest epoch. Only `time_start_channels` states it today. A
  row whose channels run longer epochs than the shortest it states can
  time out before a stop record that is on time.
- The channel model takes the sample of a TIMEBASE or OVERRUN stop that
  the design reports earlier than a STOP the model applied, without
  judging it, because behind a held ring or in a block a restart left
  incomplete the specification allows the earlier stop. For a command of
  the epoch such a stop names, when no sample of that epoch was read, the
  model takes the APPLIED or LATE status the design reported before the
  stop record, which section 4.10 allows.
- Two points of the specification were found unclear while writing the
  top-level rows and are not settled in it. `RING_NEWEST` reads 0 both
  before any block of a timebase completes and when block 0 is the newest
  complete block. A `TIC_NEXT_HI` write has no bound from its response to
  the unit, where `TIC_NOW` has 8 core cycles.
- Every cover point of the test plan is hit by `make coverage`. Several
  points were redefined where the design makes the
  planned event impossible (ingest `c_min_spacing`, `c_read_behind_load`,
  `cg_acq_job` with 63 bins, and `c_abort_search`, whose first form was a
  clear with a frame cut short, which section 10.7 forbids). The
  scheduler's `c_window_edge` binds to internal signals of
  `kg_sched_dispatch`, so a rename there breaks the coverage build. Coverage
  runs 11 short top rows; the other top rows, the further parameter sets and
  the model rows are not counted. The loop proof is bounded at depth 112.
- `make synth` of the whole top (987,212 cells) is constrained with a
  setup margin of 150 ps on the core clock (`syn/constraints.sdc`), because
  synthesis keeps no margin of its own and trades spare time for area. The
  layout estimate meets 575 MHz by 161 ps, on the engine's record queue
  input, and the netlist as written by 40.1 ps, on a path from the core
  reset port. A run of the tree with records taken at the job end gave
  -43.9 ps as written, on a path from the core reset port through the PPS
  command crossing's ready into the PPS step sum, which no RTL change
  touched, so the as-written figure moves with unrelated changes. The
  unit constraints of `make synth-unit` and `make pnr` (`syn/unit.sdc`)
  carry no such margin, and their units were not synthesized alone on this
  tree apart from `make pnr`. Results of nearly the same RTL have moved by
  100 to 200 ps between runs, so these margins are not stable.
  The acquisition engine, the mitigation (restart to 1,071 endpoints), the
  loop, the scheduler and the time unit take their clears through
  registered trees (`kg_clear_tree`). The acquisition's job sequencer takes
  the core reset directly, so that a START or ABORT in the first cycle after
  the release is taken. The front end, ingest, rings and DMA do not use
  trees, because their first sample or response can arrive in the restart
  or reset cycle.
- `make pnr` was run unit by unit, in ten calls on several checkouts,
  not in one call. The transforms (135,489 and 135,789 cells) are above the size at
  which a 6 GB equivalence job answers, and they are given 10 GB. Detailed
  routing of the forward and inverse transforms took seven and eight passes
  to reach no violation. The port drive and load are assumed values, not
  figures of an SoC floorplan. The ports
  of a unit are timed against a virtual clock that follows the unit's own
  clock tree, but with one latency for both corners, so outputs are padded
  at the fast corner for the spread between the corners. The register
  block failed hold by 63.1 ps on a die sized for its pins at every second
  track, whose tree spread 214 to 389 ps, and passed once its pins took
  every track on a smaller die. The fast-corner cell library has no A-to-Y
  arc on some XOR2 and XNOR2 cells, which the timer passes by, so paths
  through those arcs are not timed at that corner.
- `make gates` runs the synthesized netlist of the layout build, not the
  routed one, without delays, and only one top-level test
  (`top_register_map`). Its reset check starts both resets together from
  power-up. A run of it found the command queue using unwritten RAM words
  and unreset registers in its control path, now fixed and asserted known
  by the queue's checker, and a START reading the configuration of a
  channel never written since reset, which the specification now forbids
  (section 4.2). In an RTL run of the same testbench, data registers of
  the time unit, DMA, rings, registers and mitigation, and the time unit's
  event FIFO Gray pointer until its link handshake, stay unknown after
  reset; they were judged data under reset valid flags by their names and
  not reviewed one by one.
- Each memory-code source of the replica queues 96 chips, a job starts only
  when every memory source has 88 queued, and the slot in use is served
  ahead of the other slot's fill, so an epoch end on a primary code wrap
  costs one cycle. This holds up to a code-memory latency of 12 cycles (6
  at 14) in a sweep outside the suite, and memory codes shorter than about
  100 chips were not measured. A slewed job reads up to 26 code-memory
  words and a 128-cycle window up to 28 (`replica_port_share_l8`), against
  the 16 reads per block of `doc/architecture.rst` section 12.4, within one
  engine's share of the default build; four engines bursting together
  could pass theirs, and nothing tests that. The second replica window per
  job slot grew the engine and replica by about 22% in area, and the
  deeper queue by 2.9% more (123,301 cells alone). Every job's preparation
  waits for the reduction of the slewed secondary index, up to about 7
  cycles when the epoch end is far, which the occupancy rows include but no
  row measures alone.
- Command status records that wait for the dump ring are held in a FIFO of
  256 records, four register-file macros more in `kg_cmdq`, and count in
  `CMD_LEVEL` until they leave it. 256 waiting records drain in about
  11,500 cycles (80% of an L5/E5a block), and stage answers and STARTs wait
  behind them. `top_queue_status_drain` (`make test`) measured 12,141
  cycles from the ring's enable to the last of 270 waiting records, with no
  overrun. After a restart, a channel whose
  START was still queued or being positioned stays active in `CH_STATE`
  until its START has been positioned (up to about 1,030 core cycles for
  each START ahead of it), and is halted then. The order of a channel-stop
  record against the channel's waiting status records rests on the stage
  request that a started channel keeps outstanding, which the assertions
  `a_stop_after_answer` and `a_request_after_result` check, and
  `top_queue_held_restart` and `top_stop_order_held` run for a restart, a
  STOP and an overrun at the first dispatch.
- A `TIC_NEXT_HI` write that meets a restart (section 12) and a `TIC_NOW`
  that waits behind other TIC requests (section 11.1) are run by the unit
  rows `time_tic_arm_replace` and `time_tic_now_burst` and by
  `top_time_tic_burst`. The arm write swept across a restart
  (`top_time_arm_restart*`) is judged only where the ports fix the side of
  the restart it falls on. Between the `ENABLE` write and the timebase
  record's burst, either outcome is accepted, because the moment the
  restart reaches the unit is not seen at the ports. A write 11 cycles
  before the timebase interrupt was still moved to `C0`, and one from 7
  cycles before it was taken as written.
- The C/N0 estimator of section 6.6 is biased away from the set value in
  double precision as well as in the hardware (`top_loop_cn0_steps` reads
  45 dB-Hz for a set 27, double precision 44.87; `top_loop_pull_in` reads
  57 for a set 60, double precision 56.66). With the shorter window shift
  the fixed-point result is within 1.69 dB of double precision over 160
  windows (`loop_cn0_low`).
- Commands naming the epoch after the one in progress are LATE once the
  channel has read a sample of the epoch in progress, or, for an epoch that
  begins on a block's first sample, once that block is complete, because the
  commands of epoch x are staged then, as section 5.3 allows. Commands two
  epochs ahead come back APPLIED (`top_channel_near_commands`,
  `top_aligned_commands`), which read `CH_EPOCH` or `RING_NEWEST` to bound
  c. STARTs are taken one at a time, and each can wait about 1,030 core
  cycles for its code position (section 4.7), so a START pushed behind
  others waits for theirs.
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
  `a_pending_active` is off in both cycles of a timebase restart, the
  dispatch's valid-holds property excludes the restart cycle, and the FIFO
  and accumulator-start checkers take an unknown reset (a register copy
  before its first clock edge) as asserted. The two-entry buffers that
  replaced FIFOs in the dump queue and the time unit's record merge have no
  assertions of their own beyond the order and record checkers. The
  carry-free epoch and block compares of the dispatch and the PPS edge were
  checked exhaustively at small widths outside the test suite only.
- The retiming added a cycle to the scheduler's dispatch decision, ring
  view, START acceptance, write-back and dump turns, loop configuration
  copy, status counters, window epoch reads and `CH_STATE` reads (whose
  loop fields are registered before they are merged), and to the time unit's TIC
  set, restart and PPS commands. Only the occupancy and channel rows
  measure their sum. The acquisition engine takes an ABORT or a timebase restart
  a cycle after it arrives. A raw capture passes over a raw sample that
  arrives in the three core cycles after the engine takes its START, which
  section 10.6 allows by naming the first sample through its count; this was
  found by a probe, and no row measures it. No top-level row reaches the
  acquisition engine in its first cycle after reset, because START arrives
  through the registers at least two cycles after its write; the unit rows
  `acq_first_cycle*` do. The loop's
  status can show old values in the first cycle after a one-cycle reset,
  before any register read can reach it.
- The random test's variants (`top_random_mix_overrun`, `_tic`,
  `_ring_error`) force overrun by starts outside the intact window and by
  holding the dump ring, not by more channels than the engines can serve.
  Their ring error comes with no command queued, so only dumps are
  discarded, and only DECERR was run. With TICs they push only commands for
  epochs a channel cannot have reached. The channel model stops a start
  outside the intact window at the push, while the block stops it at its
  first dispatch, so the test sends such a channel no commands. The
  scoreboard's overrun check takes a block before the first complete block
  of the current timebase as lost, and judges a record read after a later
  restart against that restart, which is more lenient. Rate register reads are
  checked only on running channels and only where the model has settled
  every epoch the read can come from. The logs do not tell whether a STOP
  naming the start epoch came back LATE on these seeds.
- Several values of the engine's job (the TIC test, sample indices, the
  slot-check limit) are registered during job preparation and must settle
  before the window fill ends, which is argued from the design and checked
  by no assertion. The acquisition decimator's sign test relies on a value
  range argued in a comment, not proved. The scheduler's side reads of the
  channel window are now granted a cycle later and block picks for two
  cycles.
- The replica's retimings, and the CORDIC's copied shift controls, were
  checked by the tests and their checkers only, not by an equivalence run
  against the previous RTL. The replica window's head and tail code walk
  is now its slowest path in unit synthesis. A shift of a one-bit value by the slot number into the per-slot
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
- The duplicate-block report still pairs testbench text with RTL where it
  is a port or connection list: the gate-level stand-in `tb_gates_top.sv`
  declares the ports of `kg_top`, and the acquisition control testbench
  connects `kg_acq_control_path` as `kg_acq.sv` does. The scheduler
  testbench's stage-merge reference is written per field from the
  precedence of the interface specification and no longer repeats the merge
  RTL. The report does not read `.svh` files. The first-cycle testbench
  `tb_acq_first_cycle.sv` repeats the memory and load stand-ins of
  `tb_acq_engine.sv` with small differences, and the modules split out of
  the scheduler repeat parts of each other's port lists.
- An ABORT is seen by the acquisition checker's cover point without the
  abort signal itself, so `c_abort_search` cannot tell an abort in the
  stream from one after the stream's natural end. The six-cycle frame
  commitment of section 10.7 is tested with frames back to back only, not
  with a gap held by the bin credit.
- No row reads `CH_EPOCH` across the borrow at bit 16 of the window's
  split decrement (stored epochs 0x10000 and 0), so that step is argued
  from the code only.
