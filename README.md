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

| Feature | State |
|---------|-------|
| Sample ingest: receiver count, restart handshake, clock-loss watchdog, histograms, AGC | built, unit-tested |
| Front end: NCO mixers, half-band decimators to 20.46, 10.23 and 40.92 Msps | built, unit-tested bit-exact against the C model |
| Mitigation: pulse blanker, requantizer with fixed or adaptive scale, window statistics | built, unit-tested bit-exact against the C model |
| Adaptive notches | not built (pass-through slots) |
| Sample rings with per-engine copies and slot checks | built, unit-tested |
| Registers, interrupts, DMA with four rings and loads | see known issues |
| Scheduler, command queue, replica generator, code memory, correlator engines | see known issues |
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

No figure has been measured yet.

## Known issues

- The loop engine, acquisition engine and measurement and time unit are not
  built. Their records are never written and `pps_out` stays low.
