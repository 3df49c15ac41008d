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
| Command queue | built, unit tests, at the top |
| Scheduler, code memory, replica generator, correlator engines | see known issues |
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

The tools that run each step, their versions and their options are in
`tools/README.rst`. The C reference model is in `dv/model/`.

## Measured results

The figures below were measured on this tree. Each names the make target
that produced it.

| Figure | Requirement | Measured | Target that measured it |
|--------|-------------|----------|-------------------------|
| Core clock slack, default build, netlist as written (slow corner) | 0 ps or more at 575 MHz | +73 ps | `make synth` |
| Layout build, setup slack core / ADC clock, slow corner | 0 ps or more | +341 ps / +8,939 ps | `make pnr` |
| Layout build, hold slack core / ADC clock, fast corner | 0 ps or more | +11.8 ps / +29.3 ps | `make pnr` |
| Layout build, router DRC violations | 0 | 0 | `make pnr` |
| Layout build, routed netlist equal to the RTL | equal | equal | `make pnr` |
| Front end and mitigation against the C model | bit-exact | bit-exact | `make test` (`dfe_*`, `mitig_*`, `top_sample_*`) |
| Prompt against double-precision correlation | within 0.1 dB | not measured on the RTL (no engine at the top) | `make test` (`top_channel_prompt_accuracy`) |
| Occupancy and overrun with 128 L5/E5a channels over 5 ms | at most 80%, no overrun | not measured (no engine at the top) | none yet |
| 41-bin 16,384-point search throughput | at least 1.8 samples a cycle | not measured (no acquisition engine) | none yet |
| Acquisition detection at 42 dB-Hz | at least 95% of 200 cases | not measured (no acquisition engine) | none yet |
| Arctangent error | within 2^-12 cycle | not measured (no loop engine) | none yet |

The synthesis and layout figures are of the top as it stands. The engine and
acquisition read ports of the rings and the record streams of the DMA are tied
off there, so synthesis removes the ring RAMs and most of the DMA writers.
Those units were synthesized alone and met 575 MHz, but were not laid out.

## Known issues

- The scheduler, code memory, replica generator and correlator engines are
  not in `kg_top` yet. The channel window answers every access with SLVERR, a
  START waits at the head of its channel's queue for ever, no dump is ever
  written and the rings' engine ports are idle.
- The seven `top_channel_*` tests are listed as known failures for that
  reason. They stop at the first refused channel-window write.
- The loop engine, acquisition engine and measurement and time unit are not
  built. Their registers are plain storage, their records are never written,
  `pps_out` stays low and `event_in` is ignored.
- The two adaptive notches of each sub-band are not built. Their slots pass
  samples through and `MIT_NOTCH_FREQ` reads zero.
- None of the requirements' targets except bit-exactness of the sample path
  has been measured, because the units that produce them are missing.
- The timebase restart and `core_rst_n` fan out to the synchronous clears of
  the front end, mitigation and rings from one flop each, with only 18 to
  43 ps of estimated slack. The load grows as units join.
- The asynchronous clock groups of the constraints put no maximum-delay bound
  on the Gray-pointer and handshake crossings.
- Only 18 of the 30 mutants are drawn, because the remaining units are not
  built. Both allowed waivers are used (m006, m015), argued from the code and
  not proved by an equivalence tool. Row m005 faults a checker line, because it
  was drawn before the draw left checkers out.
- Line and branch coverage and formal proofs are not run in CI yet.
- The ingest unit testbench reads two internal signals of the design.
- `top_clock_stop` allows the clock-loss interrupt up to 10 core cycles
  beyond the specified bound when timed from the last ADC edge, because the
  specification times it from the sample's arrival in the core.
- The end-of-block slot check of the rings cannot see a timebase restart
  during a read. It relies on every restart stopping every channel.
