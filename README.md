# Kalgoorlie-GNSS Baseband Subsystem

Kalgoorlie-GNSS is a 128-channel, dual-band, multi-constellation GNSS
baseband subsystem in SystemVerilog. It takes a complex 4-bit ADC pair
carrying L1/E1/G1 and a real 4-bit ADC carrying L5/E5a, forms three
sub-bands, correlates channels in time-multiplexed engines and writes dump,
measurement, acquisition and snapshot records to rings in system memory over
AXI4. The ports, registers, commands and record formats are specified in
`doc/interface.rst`, the design in `doc/architecture.rst`.

## Block diagram

```
 adc_clk domain            core_clk domain (575 MHz)
 +------------+  async  +-----+   +--------+   +-------+   +-----------+
 | ADC capture|--FIFO-->| DFE |-->| mitig  |-->| rings |-->| engines   |
 | rx counter |         | NCO |   | blank, |   | 3 x   |   | (8 lanes, |
 | AGC words  |<-hshk---| HB  |   | notch, |   | 8,192 |   | 6 taps)   |
 +------------+         +-----+   | requant|   +-------+   +-----------+
                                  +--------+       |          |  ^
                                                   v          v  |
 +--------------+  +-----------+  +-----------+  +---------------+
 | AXI4-Lite    |->| registers |->| scheduler |<-| command queue |
 | subordinate  |  | interrupts|  | contexts  |  +---------------+
 +--------------+  +-----------+  +-----------+
                                       |  dump queue
                                       v
                        +------------------------------+
                        | DMA: 4 rings, loads, AXI4 128|---> m_axi_*
                        +------------------------------+
```

## Features

The following table gives the state of each part of the block.

| Part | State |
|------|-------|
| Sample ingest: receiver count, restart handshake, clock-loss watchdog, histograms, AGC | built, unit and top-level tests |
| Front end: NCO mixers, half-band decimators to 20.46, 10.23 and 40.92 Msps | built, bit-exact against the C model in unit and top-level tests |
| Mitigation: pulse blanker, requantizer with fixed or adaptive scale, window statistics | built, bit-exact against the C model in unit and top-level tests |
| Adaptive notches | not built, the two slots pass samples through |
| Sample rings with per-engine copies and the end-of-block slot check | built, unit tests |
| Registers, interrupts and the software header (`rtl/include/kg_regs.h`) | built, unit and top-level tests |
| DMA: four ring writers, code-memory and snapshot loads, AXI4 manager | built, unit tests, loads tested at the top |
| Command queue, scheduler and context store, code memory | built, unit tests, channel tests at the top |
| Replica generator and correlator engines | built, unit tests against an independent reference, channel tests at the top against the C model |
| Loop engine, acquisition engine, measurement and time | not built |

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab mutants
```

| Target | What it runs |
|--------|--------------|
| `make lint` | Verilator `-Wall` and slang on every shipped build (default, 16 channels, one and four engines, four lanes, 4,096 points, and the layout build) |
| `make test` | Every unit and top-level test in `dv/tests.tsv`, `dv/unit/*/tests.tsv` and `dv/top/tests.tsv`, on fixed seeds with assertions on |
| `make elab` | The elaboration check for latches, combinational loops and undriven or multiply driven nets |
| `make mutants` | The joined rows of `dv/mutants/mutants.tsv`, deliberate one-line faults run on copies |
| `make synth` | Synthesis of the default build at 575 MHz on the ASAP7 slow corner (outside CI) |
| `make pnr` | Synthesis, layout and equivalence of the layout build: 32 channels, one engine, 4,096 points (outside CI) |
| `make coverage` | Every passing test row under Verilator with line and branch coverage, figures per unit against 90% (outside CI) |
| `make formal` | SymbiYosys proofs at small sizes: FIFOs, handshake, command-queue links, channel pick (outside CI) |

The tools that run each step, their versions and their options are in
`tools/README.rst`. The C reference model is in `dv/model/`.

## Measured results

The figures below were measured on this tree. Each names the make target
that produced it.

| Figure | Requirement | Measured | Target that measured it |
|--------|-------------|----------|-------------------------|
| Core clock slack, default build, by the layout estimate (slow corner) | 0 ps or more at 575 MHz | +41 ps (370,541 cells) | `make synth` |
| Core clock slack, default build, netlist as written before buffering | 0 ps or more at 575 MHz | -502 ps, on an unbuffered net of fan-out 35 to the scheduler's configuration RAM address | `make synth` |
| Layout build, worst setup slack, slow corner (core clock period at least 1,548 ps) | 0 ps or more | +190.9 ps | `make pnr` |
| Layout build, worst hold slack, fast corner | 0 ps or more | +13.8 ps | `make pnr` |
| Layout build, router DRC violations | 0 | 0 | `make pnr` |
| Layout build, routed netlist equal to the RTL | equal | inconclusive (exit 2), which counts as a failure | `make pnr` |
| Front end and mitigation against the C model | bit-exact | bit-exact | `make test` (`dfe_*`, `mitig_*`, `top_sample_*`) |
| Prompt against double-precision correlation | within 0.1 dB | 0.0315 dB worst over 16 epochs | `make test` (`top_channel_prompt_accuracy`) |
| Engine switch cost between blocks | at most 4 cycles | 3 cycles | `make test` (`corr_throughput_l8`, `corr_throughput_l4`) |
| Formal proofs at small sizes | every proof passes | 14 of 14 (one bounded at depth 10) | `make formal` |
| Occupancy and overrun with 128 L5/E5a channels over 5 ms (acquisition not running, it is not built) | at most 80%, no overrun | 58.5% on each engine, no overrun | `make test` (`top_occupancy`) |
| 41-bin 16,384-point search throughput | at least 1.8 samples a cycle | not measured (no acquisition engine) | none yet |
| Acquisition detection at 42 dB-Hz | at least 95% of 200 cases | not measured (no acquisition engine) | none yet |
| Arctangent error | within 2^-12 cycle | not measured (no loop engine) | none yet |

The synthesis and layout figures are of the whole top as it stands, the
layout at 32 channels, one engine and 4,096 points. An earlier layout, taken
before the channel path joined the top, was proved equal to its RTL.

## Known issues

- `top_overrun_seed7` is a known failure and shows data loss: when channel 56
  overruns, its stop record names epoch 5 and next sample 15,360, but the dump
  of epoch 4 (which ended at sample 14,647) never reaches the ring. Section
  4.11 allows only the epoch in progress to go undumped.
- `top_overrun` checks the ring records only. With the C model on, the model
  rolls a stopped channel back past dumps the scoreboard has already taken.

- `top_channel_deadline` is a known failure. A command found LATE for epoch
  c + 1 can arrive before the dump of epoch c, and the C model then rolls back
  a dump that the scoreboard has already taken, so the model trails the ring
  by one epoch. The hardware's dumps were continuous in that run.
- An epoch boundary that falls exactly on the end of a block is applied by
  the engine with that block, so the scheduler stages epoch E + 1 while the
  newest correlated sample is still in E - 1. A command naming c + 2 pushed
  then is reported LATE, against section 5.3. This was found by reading the
  code and has no test yet.
- The engine's epoch split costs 2 cycles, plus about 15 with a slew and 1
  to 2 with a TIC, against 1 cycle in the plan. A dispatch carries one TIC, so
  two TICs in one block cannot both be latched, and the TIC latch record
  carries a TIC number of 0 and a period truncated to 8 bits.
- The loop engine, acquisition engine and measurement and time unit are not
  built. Their registers are plain storage, their records are never written,
  `pps_out` stays low and `event_in` is ignored. Tracking and Tong modes
  therefore have no effect, and the PHASE_LOCK dump flag is always 0.
- The two adaptive notches of each sub-band are not built. Their slots pass
  samples through and `MIT_NOTCH_FREQ` reads zero.
- The acquisition targets and the arctangent target have not been measured.
  The occupancy target was measured without acquisition running.
- `make pnr` fails: the equivalence check of the latest routed layout ended
  inconclusive (exit 2) after its hour, with 19,121 registers of the RTL left
  unpaired. Its own diagnosis asks for the resets (`core_rst_n`, `adc_rst_n`)
  to be named in the job, which the project's job file does not do yet.
  In `make synth` of the full top, the scheduler's configuration RAM read
  address fans out unbuffered to 35 macro pins and misses by 502 ps before
  buffering. The layout estimate meets the clock by 41 ps, a thin margin.
- The timebase restart and `core_rst_n` fan out to the synchronous clears of
  the front end, mitigation and rings from one flop each, with only 18 to
  43 ps of estimated slack. The load grows with the engines at the top.
- The asynchronous clock groups of the constraints put no maximum-delay bound
  on the Gray-pointer and handshake crossings.
- 23 of the 30 design faults of the mutant table are drawn. The seven left
  are for the loop, acquisition and time units, which are not built. Both allowed waivers are used (m006,
  m015), argued from the code and not proved by an equivalence tool. Row
  m005 faults a checker line, because it was drawn before the draw left
  checkers out.
- Line and branch coverage and formal proofs are not run in CI yet. The one
  complete `make coverage` run, taken while the engine testbench could not be
  built under Verilator, gave at least 90% of lines and branches in ten
  units; the engine (64% lines), replica generator (75%) and top (67%) fell
  short. That run predates fixes to the coverage script, and no full run has
  been made since. The command queue's formal proof covers its list logic at
  4 and 8 entries only, not the 256 entries of the build.
- The ingest unit testbench reads two internal signals of the design.
- `top_clock_stop` allows the clock-loss interrupt up to 10 core cycles
  beyond the specified bound when timed from the last ADC edge, because the
  specification times it from the sample's arrival in the core.
- The end-of-block slot check of the rings cannot see a timebase restart
  during a read. It relies on every restart stopping every channel.
- A START is seen by the scheduler only when it reaches the head of its
  channel's queue, so a channel-window write between the push and that
  moment is still accepted, although the specification counts the channel as
  active from the push.
