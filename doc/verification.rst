.. ==========================================================================
.. verification.rst : verification plan and test plan of kg_top
.. ==========================================================================

==========================================
Kalgoorlie-GNSS Baseband: Verification
==========================================

1 Verification approach
=======================

The block is verified against ``doc/interface.rst``, which is its
specification. The reference model and the tests are written from that
document and not from the RTL. Where the design and the model disagree, the
specification decides which of the two is fixed. Expected values come from
the C reference model or from an independent implementation in the
testbench, and never from the design.

Verification runs at two levels. The hardest units have testbenches of
their own, and the top-level testbench reaches ``kg_top`` through its ports
alone. Every test is a row of a test table and runs under ``make test`` on
a fixed seed with assertions on.

1.1 Reference model
-------------------

The reference model is written in C and called from the testbenches over
DPI-C. It has no clock. It takes samples, settings and commands as they
reach the ports and produces the results that the specification defines,
bit for bit. Its parts are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 46 28

   * - Files in ``dv/model/``
     - Contents
     - Used by
   * - ``kg_model.c``, ``kg_model_dpi.sv``
     - Front-end mixers and half-band stages, pulse blanker, requantizer
       and window statistics, histograms and the AGC loop
     - ``tb_dfe``, ``tb_mitig``, ``tb_top``
   * - ``kg_signal.c``
     - Signal synthesis: satellites from random codes with code delay,
       Doppler and Doppler rate, data bits, secondary codes, noise at a set
       C/N0, and CW and pulsed jammers, quantized to ADC codes
     - ``tb_top``
   * - ``kg_channel.c``, ``kg_channel_dpi.sv``
     - Channel correlation: command entry checks and statuses, dumps,
       channel stops and TIC latches, with a double-precision prompt path
     - ``check_channel.py`` only, until the scheduler and engines are in
       ``kg_top``

Two NumPy scripts check the model independently. ``check_model.py``
recomputes the front end, mitigation, histograms and LFSR codes from the
equations of the specification and measures the C/N0 of the synthesized
signal. ``check_channel.py`` recomputes the entry checks, seven directed
channels and two random channel sets over the three sub-bands, their TIC
latches, and the prompt against double precision. Each prints PASS or FAIL.
They are run by hand (``python3 dv/model/check_model.py`` and
``python3 dv/model/check_channel.py``) and are not part of ``make test``.

The model does not cover the loop engine, the acquisition engine, or the
TIC bookkeeping, events and PPS of the measurement and time unit yet. Tracking and Tong-search modes are left out
until the loop arithmetic is specified. The NumPy check of the acquisition
transform will be written with the acquisition model.

The correlator engine testbench uses a sample-by-sample reference of its
own, ``dv/unit/corr/corr_ref.c``, written apart from the channel model. The
two references cover the same arithmetic, and no test compares them yet.

1.2 Unit testbenches
--------------------

Each unit testbench drives the interfaces of its unit with random traffic
and backpressure, resets it in mid-traffic and compares its outputs with the
reference named in the following table. The testbenches are in the unit
folders under ``dv/unit/``, with ``tb_codemem`` beside ``tb_sched``.

.. list-table::
   :header-rows: 1
   :widths: 18 16 30 36

   * - Testbench
     - Unit
     - Reference
     - Stimulus
   * - ``tb_ingest``
     - ``kg_ingest``
     - Testbench model of the receiver count, restart handshake, histograms
       and AGC, with the timing bounds of sections 3.3 to 3.5
     - ADC periods drawn from a range, clock stops, resets of each domain
       alone, ``ENABLE`` changes, 64-bit count carries
   * - ``tb_dfe``
     - ``kg_dfe``
     - C model
     - Random codes, tones, full scale, restart counts at carries, resets
       in the sample stream
   * - ``tb_dfe_halfband``
     - ``kg_dfe_halfband``
     - Direct-form sum written in the testbench
     - Extreme inputs that saturate, restarts and resets
   * - ``tb_mitig``
     - ``kg_mitig``
     - C model
     - Random settings per segment, restarts and resets in traffic, samples
       of several sub-bands in one cycle
   * - ``tb_ring``
     - ``kg_ring``
     - Store of expected samples in the testbench
     - One, two and four engines, acquisition reads, reads under writes,
       restarts and resets
   * - ``tb_sched``
     - ``kg_sched``
     - Start, slew and stage-merge references in the testbench, with
       stand-ins for the command queue and the engines
     - Channel window, intact-window edge, class order, slews, stage
       merge, stops, four engines at once, random traffic, timebase restart,
       engine counters
   * - ``tb_codemem``
     - ``kg_codemem``
     - Memory model in the testbench
     - Three or five clients with the load port writing
   * - ``tb_cmdq``
     - ``kg_cmdq``
     - Reference of the rules of sections 5.2 to 5.4, with a scheduler
       stand-in
     - Random pushes, a full queue, stops with commands queued, reset in
       mid-traffic, 16, 32 and 128 channels
   * - ``tb_corr``
     - ``kg_corr`` with ``kg_replica``
     - ``corr_ref.c``
     - Random codes, modulations and tap offsets, rate, tap, slew and stop
       commands on random epochs, TICs, an overwritten block, timebase
       restart and core reset, four and eight lanes
   * - ``tb_dma``
     - ``kg_dma``
     - Ring, interrupt and load models in the testbench
     - Random AXI4 ready and latency, responses reordered between IDs,
       SLVERR and DECERR on chosen ranges, full rings, reset
   * - ``tb_regs``
     - ``kg_regs``
     - Register reference of sections 8 and 9 in the testbench
     - Every register, address and data orders, a read and a write in one
       cycle, W1C races, first access after reset, smallest and largest
       builds
   * - ``tb_ram``, ``tb_fifo``, ``tb_async_fifo``, ``tb_cdc_handshake``
     - Common wrappers
     - Scoreboards in the testbench
     - Random traffic and resets of one side

1.3 Top-level testbench
-----------------------

The top-level testbench (``dv/top/tb_top.sv``) instantiates ``kg_top`` with
its default parameters. A test is chosen with ``+test=NAME`` and fails when
any part of the testbench has counted an error. The parts are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Part
     - Role
   * - ``tb_adc_driver``
     - Drives the three ADC inputs from the model's signal synthesis. The
       gain words act on the next sample, as an RF gain would.
   * - ``tb_axil_driver``
     - Firmware accesses with random valid and ready delays, and checks of
       the responses and read data
   * - ``tb_axi_memory``
     - System memory behind the AXI4 manager, with random latency, responses
       reordered between IDs, SLVERR and DECERR on chosen address ranges,
       and owed responses either returned or dropped during a core reset
   * - ``tb_sample_monitor``
     - Scoreboard of the sample path. It keeps the ADC codes by receiver
       count, replays them into the model from the restart count that
       firmware reads, and compares histogram windows, AGC words and
       mitigation window statistics.
   * - ``tb_axil_checker``, ``tb_axi_checker``
     - Protocol assertions on the two AXI ports
   * - Port assertions in ``tb_top``
     - Interrupt outputs low in core reset, AGC words and PPS outputs low in
       ADC reset, and no unknown control output after either reset
   * - ``tb_watchdog``
     - Cycle limit of a test, 4,000,000 core cycles unless ``+watchdog``
       sets another

``kg_top`` contains sample ingest, the front end, mitigation, the rings,
the registers, the DMA and the command queue today. No record source is
connected to the rings yet, so the memory model serves load reads only.

1.4 Checkers
------------

Assertions sit in checker modules that are bound to the units. A unit
testbench compiles its unit's checker list
(``rtl/<unit>/<unit>_checkers.f``), and the top-level testbench compiles
``rtl/kg_top_checkers.f``, so the same assertions run at both levels. The
checkers and their main properties are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Properties
   * - ``kg_fifo_checker``, ``kg_async_fifo_checker``,
       ``kg_cdc_handshake_checker``
     - No overflow or underflow, order, Gray-code steps, data held under
       backpressure, ports closed in reset
   * - ``kg_ingest_checker``
     - Receiver count steps by one, first sample only after a restart and
       carrying the restart count, four-phase restart handshake,
       ``CLOCK_LOST`` and histogram events
   * - ``kg_dfe_checker``
     - Input spacing, index steps, first flag after a restart, quiet in
       reset
   * - ``kg_mitig_checker``
     - Fixed latency, output order and range, blanked samples are zero,
       window events and counts, notch frequency reads zero
   * - ``kg_ring_checker``
     - Equal writes to every copy, newest-block steps, no read under a
       write, acquisition priority, one response per request
   * - ``kg_sched_checker``
     - One owner per channel, write-back only from the owner, dumps of a
       channel in epoch order, one stage request per channel
   * - ``kg_cmdq_checker``
     - Entries conserved and released in order, refusal only when full,
       one response per push, stage answers only to requests, records held
       under backpressure
   * - ``kg_codemem_checker``
     - One grant per cycle and fixed read latency
   * - ``kg_corr_checker``
     - Lanes in order, sample count follows the lanes, at most two jobs,
       dumps in epoch order, records held under backpressure
   * - ``kg_dma_checker``
     - AXI4 handshakes held, burst shape and 4 KB rule, at most eight reads
       and eight writes outstanding, write pointer moves only past OKAY
       responses, quiet in reset
   * - ``kg_regs_checker``
     - AXI4-Lite handshakes held, one transaction at a time, response
       codes, error reads return zero, command and window handshakes

The replica generator has no checker of its own. It is checked through the
correlator engine.

1.5 Invariants
--------------

The invariants of the block are held by assertions and by bit-exact
comparison, as in the following table. None of them is checked at the top
level yet, because the scheduler and engines are not in ``kg_top``.

.. list-table::
   :header-rows: 1
   :widths: 38 32 30

   * - Invariant
     - Assertions
     - Tests
   * - Every sample of a channel's sub-band, from its start sample on, is
       correlated once per tap and in order
     - ``kg_corr_checker`` (lanes in order, count follows lanes)
     - ``corr_*``, records compared with ``corr_ref.c``
   * - At most one engine holds a channel
     - ``kg_sched_checker`` (dispatch and write-back ownership)
     - ``sched_all_e4``, ``sched_all_e4_ch16``, ``sched_all_e4_ch128``
   * - Code and carrier phase equal the start phase plus the sum of the
       applied rates
     - None
     - ``corr_*``, write-back state compared field by field
   * - A command takes effect at the epoch it names or is rejected with a
       status
     - ``kg_cmdq_checker`` (stage epoch, one response per push)
     - ``cmdq_*``, ``sched_all_*``
   * - Dumps of a channel leave in epoch order, and their sample counts sum
       to the samples elapsed
     - ``kg_corr_checker`` and ``kg_sched_checker`` (epoch order)
     - ``corr_*``, ``sched_all_*``

1.6 Test runs
-------------

Each row of a test table gives a name, a file list, the testbench top, a
seed, the expected outcome (``pass`` or ``known-fail``), extra arguments and
flags. ``make test`` runs the rows of ``dv/tests.tsv``,
``dv/unit/*/tests.tsv`` and ``dv/top/tests.tsv`` in parallel, and
``make test TESTS=REGEX`` runs the rows whose names match.

A row with the flag ``random-state`` starts the flops of the design from
random values drawn from its seed, so that no logic can rely on initial
values. Every testbench has a cycle watchdog that fails the run. The runner
stops a run after 600 s of wall-clock time and reports TIMEOUT, and reports
a run that does not compile as BUILD-ERROR. Neither is a pass. A row marked
``known-fail`` stays in the table and does not fail ``make test``. Two rows
are marked so today (``top_channel_deadline`` and ``top_overrun_seed7``),
and both are among the README's known issues.

1.7 Mutants
-----------

Deliberate one-line faults are kept in ``dv/mutants/mutants.tsv``.
``dv/mutants/draw.sh`` draws the lines of a unit with a fixed seed and picks
each fault from a fixed list of operators. ``make mutants`` applies each
joined row to a copy of the tree under ``build/mutants/`` and runs the
row's test, after that test has passed on the product tree. A mutant is
killed only when its test fails. A build error or a wall-clock time-out is
not a kill, while the cycle watchdog is one. The rows recorded today are
counted in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Unit
     - Rows
     - Killed
     - Waived
   * - ``dfe``
     - 3
     - 3
     -
   * - ``ring``
     - 3
     - 2
     - ``m006``
   * - ``mitig``
     - 2
     - 2
     -
   * - ``ingest``
     - 3
     - 3
     -
   * - ``dma``
     - 2
     - 2
     -
   * - ``regs``
     - 1
     - 0
     - ``m015``
   * - ``cmdq``
     - 2
     - 2
     -
   * - ``sched``
     - 3
     - 3
     -
   * - ``corr``
     - 3
     - 3
     -
   * - ``replica``
     - 2
     - 2
     -
   * - Total
     - 24
     - 22
     - 2

Row ``m005`` changes a checker line rather than the design, because it was
drawn before the draw left checkers out, so 23 of the 30 design faults are
drawn. The seven rows still to come belong to the loop, acquisition and time
units, which are not built. The table allows at most two waived rows, and
both are used. Neither waiver has been proved by an equivalence tool. Rows
removed because they did not build or their line went are recorded in the
table's header. CI runs ``make mutants`` on the joined rows.

2 Test plan
===========

2.1 Features
------------

The features of the specification are listed by section in the following
table, with the rows that cover them today. A name ending in ``*`` stands
for every row that begins with it. The names in the last column are tests
still planned, which do not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 8 26 40 26

   * - Section
     - Feature
     - Tests today
     - Tests planned
   * - 2.1
     - Build parameters at their ends
     - ``regs_smallest``, ``regs_largest``, ``cmdq_channels16``,
       ``sched_all_e1_ch16``, ``sched_all_e4_ch16``, ``sched_all_e4_ch128``,
       ``ring_engines1``, ``ring_engines4``, ``corr_random_l4_s1``,
       ``corr_memory_l4``
     - ``top_build_ch16``, ``top_build_eng1``, ``top_build_eng4``,
       ``top_build_lanes4``, ``top_build_fft4096``
   * - 2.2
     - AXI4-Lite and AXI4 protocol, constant fields, IDs, 4 KB rule,
       outstanding limits
     - Every ``top_*`` row (protocol checkers), ``regs_*``, ``dma_*``,
       ``top_load``
     - ``top_ring_records``
   * - 2.3
     - Each reset alone, in mid-traffic, and an access in the first cycle
       after it ends
     - ``top_resets``, ``top_sample_restart``, ``regs_*``,
       ``ingest_resets*``, ``dma_seed*``, ``cmdq_seed*``,
       ``corr_restart_*``, ``mitig_random_*``, ``dfe_seed*``,
       ``common_async_fifo_*``, ``common_cdc_handshake_*``
     - ``top_reset_channels``
   * - 3.1, 3.2
     - ADC codes and the 64-bit receiver count
     - ``ingest_stream``, ``ingest_carry``, ``ingest_ratios*``,
       ``top_sample_stats``, ``top_clock_stop``
     -
   * - 3.3
     - Timebase restart, restart count and opening bound
     - ``ingest_resets*``, ``ingest_enable*``,
       ``ingest_restart_short_reset``, ``ingest_all_random``,
       ``top_sample_restart``, ``top_resets``
     - ``top_timebase_channels``
   * - 3.4
     - Clock-stop watchdog
     - ``ingest_clock_stop``, ``top_clock_stop``, ``top_interrupts``
     - ``top_clock_stop_channels``
   * - 3.4
     - ADC histograms
     - ``ingest_stream``, ``ingest_ratios*``, ``ingest_all_random``,
       ``top_sample_stats*``
     -
   * - 3.5
     - AGC loop and manual words
     - ``ingest_agc``, ``ingest_all_random``, ``top_sample_stats*``,
       ``top_resets``
     -
   * - 3.6
     - Front-end mixers and half-band stages, bit-exact
     - ``dfe_seed*``, ``dfe_random_state*``, ``dfe_halfband_*``,
       ``top_sample_stats*``
     -
   * - 3.7
     - Pulse blanker, requantizer and window statistics
     - ``mitig_random_*``, ``mitig_random_state``, ``top_sample_stats*``
     -
   * - 3.7
     - Adaptive notches (not built, pass-through)
     - None
     - ``mitig_notch``
   * - 3.8
     - Sample rings, block slots and the intact window
     - ``ring_engines1``, ``ring_engines2``, ``ring_engines4``,
       ``ring_random_state``
     - ``top_overrun``
   * - 4.1, 4.2
     - Channel life cycle, configuration words, refused STARTs
     - ``sched_all_*``, ``cmdq_*``
     - ``top_channel_window``
   * - 4.3 to 4.6
     - LFSR and memory codes, secondary codes, modulations, taps, carrier
       wipe-off and accumulators
     - ``corr_random_*``, ``corr_memory_*``, ``corr_random_state_*``
     - ``top_channels_open``
   * - 4.7
     - Start on any lane, in the future or in the past, lengthened first
       epoch
     - ``corr_random_*``, ``sched_all_*``
     - ``top_channels_open``, ``top_g1_short_epoch``
   * - 4.8
     - Epoch-boundary updates, last push wins
     - ``corr_random_*``, ``sched_all_*``, ``sched_loop_present``,
       ``cmdq_*``
     - ``top_stage_merge``
   * - 4.9
     - Code slew and lengthened epochs
     - ``corr_random_*``, ``sched_all_*``
     - ``top_slew_wrap``, ``top_slew_backward_bit_grid``
   * - 4.10
     - Stop and retirement of queued commands
     - ``corr_random_*``, ``sched_all_*``, ``cmdq_*``
     - ``top_queue_retire``
   * - 4.11
     - Overrun
     - ``corr_overrun_l8``, ``sched_all_*``
     - ``top_overrun``, ``top_overcommit``
   * - 4.12
     - Order of dumps and status records
     - ``corr_*``, ``sched_all_*``, ``cmdq_*``
     - ``top_channels_open``
   * - 5.1, 5.2
     - Command format and entry checks
     - ``cmdq_*``, ``regs_seed*``, ``top_interrupts``
     - ``top_commands``
   * - 5.3, 5.4
     - Outcomes, queue depth, ``CMD_LEVEL`` and ``CMD_REFUSED``
     - ``cmdq_*``, ``top_interrupts``
     - ``top_queue_retire``
   * - 6
     - Loop engine (not built)
     - None
     - ``loop_atan_accuracy``, ``loop_tong_dismiss``, ``loop_bump_jump``,
       ``top_loop_tracking``
   * - 7.1, 7.2
     - Ring pointers, full ring, errors, discards, interrupt coalescing
     - ``dma_*``
     - ``top_ring_records``, ``top_ring_error``
   * - 7.3 to 7.5
     - Record header, dump, status and channel-stop records
     - ``corr_*``, ``cmdq_*``, ``sched_all_*``
     - ``top_channels_open``
   * - 7.6
     - Measurement records
     - ``corr_*`` (TIC latch record of the engine)
     - ``time_tic``, ``time_event``, ``time_pps``,
       ``top_timebase_channels``
   * - 7.7, 7.8
     - Acquisition and snapshot records (not built)
     - None
     - ``acq_search``, ``acq_snapshot``
   * - 8.1 to 8.10
     - Access rules, reset values and access types of every register
     - ``top_register_map*``, ``regs_*``
     -
   * - 8.4
     - Engine busy and total counters
     - ``sched_all_*``, ``regs_*``
     - ``top_occupancy_l5``
   * - 8.6, 8.7
     - Channel window and loop bandwidth table
     - ``sched_all_*``, ``regs_*``
     - ``top_channel_window``
   * - 8.8
     - Acquisition registers held while a job runs
     - ``regs_*`` (job stand-in)
     - ``acq_search``
   * - 8.10
     - Code-memory and snapshot loads, load errors
     - ``dma_*``, ``top_load``, ``top_resets``
     - ``top_codemem_load``, ``acq_snapshot``
   * - 9
     - Interrupt sources, mask, W1C and outputs
     - ``top_interrupts``, ``regs_*``, ``dma_*``
     -
   * - 10
     - Acquisition (not built)
     - None
     - ``acq_search``, ``acq_throughput``, ``acq_detection``,
       ``top_acq_match``
   * - 11.1
     - TIC (the time unit is not built)
     - ``corr_*`` (engine latch at a TIC sample on any lane)
     - ``time_tic``, ``top_tic_mid_block``, ``top_tic_late_start``,
       ``top_tic_carrier_cycles``, ``top_tic_common_sample``
   * - 11.2, 11.3
     - Events and PPS (not built)
     - None
     - ``time_event``, ``time_pps``

Note that ``top_load`` can check the read bursts and the load status only.
The code memory is not in ``kg_top`` yet, so the loaded words cannot be read
back.

2.2 Requests that meet
----------------------

The cases of section 12 of the specification are listed in the following
table with their tests.

.. list-table::
   :header-rows: 1
   :widths: 40 36 24

   * - Case
     - Tests today
     - Tests planned
   * - A command for epoch ``c`` or ``c + 1``
     - ``cmdq_*``
     - ``top_commands``
   * - Push to a full queue
     - ``cmdq_*``, ``top_interrupts``
     -
   * - Two pushes for one channel
     - ``cmdq_*``
     -
   * - A channel stops with commands queued
     - ``cmdq_*``, ``sched_all_*``
     - ``top_queue_retire``
   * - Full ring
     - ``dma_*``
     - ``top_ring_records``
   * - AXI error on a ring write
     - ``dma_*``
     - ``top_ring_error``
   * - Core reset during an AXI4 burst
     - ``dma_*``, ``top_resets``
     - ``top_ring_records``
   * - ADC reset or ``ENABLE`` cleared while channels run
     - ``sched_all_*``, ``corr_restart_*``
     - ``top_timebase_channels``
   * - Channel-window write to an active channel
     - ``sched_all_*``, ``regs_*``
     - ``top_channel_window``
   * - Code-memory load into words an active channel uses
     - ``sched_codemem*`` (load writes between client reads)
     - ``top_codemem_load``
   * - A read and a write of one register in one cycle
     - ``regs_*``, ``top_register_map*``
     -
   * - A source event and the W1C of its bit in one cycle
     - ``regs_*``
     -
   * - A TIC with two TICs pending
     - None
     - ``time_tic``
   * - A channel starts after a TIC sample
     - None
     - ``top_tic_late_start``
   * - A pending channel stops before latching
     - None
     - ``time_tic``, ``top_tic_late_start``

2.3 Corner cases
----------------

The corner cases named in the requirements are listed in the following
table. The corner-case counts that ``tb_corr`` and ``tb_sched`` print at
the end of a run (epoch ends per lane, TICs per lane, slews, rate
boundaries, stops by reason) are not required to be non-zero, so a seed
that misses a case still passes. The planned cover points of section 3.2
close this.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Case
     - Tests today
     - Tests planned
   * - An epoch ending mid-group on the epoch a rate command names
     - ``corr_random_*``, ``corr_memory_*``, ``corr_random_state_l8``.
       Rate commands land on random epochs whose ends fall on any lane, and
       every record and write-back is compared with ``corr_ref.c``.
     - ``top_rate_mid_group``, cover point ``cg_epoch_end``
   * - A slew across the primary and secondary code wrap
     - ``corr_random_*``, with slews of whole code lengths plus a fraction,
       primary codes from 3 chips and secondary codes up to 128 chips.
       ``sched_all_*``, with slews in both directions on minimum-length
       epochs and short codes against the testbench reference.
     - ``top_slew_wrap``, ``top_slew_backward_bit_grid``, cover point
       ``cg_slew``
   * - A TIC inside a half-processed block
     - ``corr_random_*``, with the TIC sample anywhere in the first six
       blocks of a channel and the latch record compared with
       ``corr_ref.c``
     - ``top_tic_mid_block``, cover point ``cg_tic``
   * - Overcommitted channels forcing overrun
     - ``corr_overrun_l8`` (block overwritten while it is read).
       ``sched_all_*`` (block ``B - 7`` stops the channel, ``B - 6`` runs,
       and random overruns).
     - ``top_overcommit``, ``top_overrun``
   * - The ADC clock stopping and restarting
     - ``ingest_clock_stop``, ``top_clock_stop``, ``top_interrupts``
     - ``top_clock_stop_channels``

In ``top_overcommit``, more L5/E5a channels are started than the engines can
carry, and the dump ring is held full for a time. The test expects OVERRUN
stop records that name the epoch in progress, the counts in ``CH_STATE`` and
``OVERRUN_COUNT``, and correct dumps on every channel that did not overrun.
In ``top_clock_stop_channels``, channels run while the ADC clock stops and
must continue without a gap once it restarts.

2.4 Design review findings
--------------------------

Each finding of ``doc/design_review.rst`` names a covering test. The rows
that cover a finding at unit level today, under other names, are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 34 58

   * - No.
     - Test named in the review
     - Rows today
   * - 1
     - ``acq_throughput``
     - None
   * - 2
     - ``top_stage_merge``
     - ``sched_all_*`` and ``sched_loop_present`` (stage merge with a loop
       stand-in)
   * - 3
     - ``top_tic_late_start``
     - None
   * - 4
     - ``ring_slot_tag``, ``top_overrun``
     - ``ring_engines*`` (slot tag checked at block reads),
       ``corr_overrun_l8``, ``sched_all_*``
   * - 5
     - ``sched_slew``, ``top_slew_wrap``
     - ``sched_all_*`` (slew positioning), ``corr_random_*``
   * - 6
     - ``sched_four_engine_pick``
     - ``sched_all_e4``, ``sched_all_e4_seed6``, ``sched_all_e4_ch16``,
       ``sched_all_e4_ch128``
   * - 7
     - ``top_queue_retire``
     - ``cmdq_*`` (retirement and a full queue), ``sched_all_*`` (stops)
   * - 8
     - ``top_codemem_load``
     - ``sched_codemem*``
   * - 9
     - ``top_slew_backward_bit_grid``
     - ``sched_all_*`` (backward slews), ``corr_random_*``
   * - 10
     - ``top_tic_carrier_cycles``
     - ``corr_*`` (whole carrier cycles in write-back and latch records)
   * - 11
     - ``ingest_restart_short_reset``
     - ``ingest_restart_short_reset``
   * - 12
     - ``top_g1_short_epoch``
     - ``corr_random_*``, ``sched_all_*`` (256-chip G1 epochs)
   * - 13
     - ``loop_tong_dismiss``
     - None
   * - 14
     - ``top_tic_common_sample``
     - None

3 Coverage closure
==================

3.1 Line and branch coverage
----------------------------

Coverage closure needs 90% of the lines and branches of the RTL, with every
exclusion given with its reason in ``dv/coverage_exclusions.txt``, and a hit
on every cover point of section 3.2. ``make coverage`` runs the test rows
under Verilator, because the simulator used by ``make test`` counts no line
or branch coverage, and prints the figures per unit. It is outside CI. No
coverage figure has been recorded yet.

3.2 Cover points
----------------

The cover points that coverage closure must hit are listed in the following
table. The rows whose state reads exists are the ``cover property``
statements in the checkers today. No other cover point exists in ``rtl/``
or ``dv/``.
A point inside a generate loop is hit once per instance (per sub-band or
per read port). Covergroups use plain coverpoints and crosses without
``binsof``, because the coverage run ignores it.

.. list-table::
   :header-rows: 1
   :widths: 24 42 22 12

   * - Name
     - Cover point
     - Where
     - State
   * - ``c_refused``
     - A push refused because the queue is full
     - ``kg_cmdq_checker``
     - exists
   * - ``c_full``
     - The queue holds 256 commands
     - ``kg_cmdq_checker``
     - exists
   * - ``c_retire_with_entries``
     - A stopped channel is retired while its entries are released
     - ``kg_cmdq_checker``
     - exists
   * - ``c_record_stall``
     - A status record waits on the record sink
     - ``kg_cmdq_checker``
     - exists
   * - ``c_request_and_push``
     - A stage request and a push in the same cycle
     - ``kg_cmdq_checker``
     - exists
   * - ``c_first_output``
     - The first sample of a timebase leaves each sub-band
     - ``kg_dfe_checker``
     - exists
   * - ``c_restart_with_sample``
     - A restart in the cycle of an ADC sample
     - ``kg_dfe_checker``
     - exists
   * - ``c_restart``
     - A timebase restart
     - ``kg_ingest_checker``
     - exists
   * - ``c_clock_lost``
     - The clock-stop watchdog fires
     - ``kg_ingest_checker``
     - exists
   * - ``c_histogram``
     - A histogram window completes
     - ``kg_ingest_checker``
     - exists
   * - ``c_start_abandoned``
     - A restart request is dropped after the acknowledge and before the
       timebase opens
     - ``kg_ingest_checker``
     - exists
   * - ``c_back_to_back``
     - Samples leave the crossing in two consecutive core cycles
     - ``kg_ingest_checker``
     - exists
   * - ``c_address_with_data``
     - Write address and data accepted in one cycle
     - ``kg_regs_checker``
     - exists
   * - ``c_data_before_address``
     - Write data accepted before its address
     - ``kg_regs_checker``
     - exists
   * - ``c_address_before_data``
     - Write address accepted before its data
     - ``kg_regs_checker``
     - exists
   * - ``c_read_and_write_offered``
     - A read and a write offered in one cycle
     - ``kg_regs_checker``
     - exists
   * - ``c_response_stalled``
     - A read or write response held by the manager
     - ``kg_regs_checker``
     - exists
   * - ``c_command_refused_wait``
     - A push waits four cycles for the queue's answer
     - ``kg_regs_checker``
     - exists
   * - ``c_first_mid_word``
     - The first sample of a timebase falls on a lane other than 0, per
       sub-band
     - ``kg_ring_checker``
     - exists
   * - ``c_three_pending``
     - Words of all three sub-bands wait for the write port at once
     - ``kg_ring_checker``
     - exists
   * - ``c_stalled_by_write``
     - A block read waits on a ring write, per read port
     - ``kg_ring_checker``
     - exists
   * - ``c_acq_over_engine``
     - The acquisition port is served ahead of engine 0
     - ``kg_ring_checker``
     - exists
   * - ``c_consecutive_picks``
     - Two engines take channels in consecutive cycles
     - ``kg_sched_checker``
     - planned
   * - ``c_window_edge``
     - A channel is dispatched with its next block at ``B - 6``
     - ``kg_sched_checker``
     - planned
   * - ``c_epoch_end_lane``
     - An epoch ends on lane ``l``, for each lane
     - ``kg_corr_checker``
     - planned
   * - ``c_slot_overwritten``
     - The end-of-block slot check finds the block overwritten
     - ``kg_corr_checker``
     - planned
   * - ``c_ring_full``
     - A ring writer waits on a full ring
     - ``kg_dma_checker``
     - planned
   * - ``c_writes_outstanding_max``
     - Eight writes outstanding
     - ``kg_dma_checker``
     - planned
   * - ``c_reads_outstanding_max``
     - Eight reads outstanding
     - ``kg_dma_checker``
     - planned
   * - ``c_error_in_flight``
     - An error response while later records of the ring are in flight
     - ``kg_dma_checker``
     - planned
   * - ``c_blank_hold``
     - A sample blanked by the hold count alone
     - ``kg_mitig_checker``
     - planned
   * - ``c_scale_step``
     - The adaptive scale steps up, and steps down
     - ``kg_mitig_checker``
     - planned
   * - ``c_halfband_saturate``
     - A half-band output saturates
     - ``kg_dfe_checker``
     - planned
   * - ``c_load_wait``
     - A code-memory load write waits behind a client read
     - ``kg_codemem_checker``
     - planned
   * - ``cg_epoch_end``
     - Lane of each epoch end, crossed with a rate command naming the next
       epoch
     - ``tb_corr``
     - planned
   * - ``cg_slew``
     - Slew direction, crossed with primary wraps crossed (none, one,
       several), secondary wrap crossed, and lengthened epoch
     - ``tb_corr``
     - planned
   * - ``cg_tic``
     - Lane of the TIC sample, crossed with its word in the block (first,
       inner, last)
     - ``tb_corr``
     - planned
   * - ``cg_status``
     - Each command status, crossed with the opcode
     - ``tb_cmdq``
     - planned
   * - ``cg_stop_reason``
     - Each stop reason, with and without commands queued
     - ``tb_sched``
     - planned
   * - ``cg_reset_phase``
     - Core reset in each AXI4-Lite phase and ADC reset while samples
       stream, each followed by an access in the first cycle
     - ``tb_top``
     - planned
   * - ``cg_interrupt``
     - Each ``INT_STATUS`` source raised, masked and cleared, on its output
     - ``tb_top``
     - planned
   * - ``cg_axi_response``
     - OKAY, SLVERR and DECERR on ring writes and on loads
     - ``tb_top``
     - planned
   * - ``cg_clock_stop``
     - Clock stops shorter and longer than ``STOP_TIMEOUT``, and
       ``ENABLE`` cleared during a stop
     - ``tb_top``
     - planned
   * - ``cg_record_kind``
     - Every record kind in its ring
     - ``tb_top``
     - planned
   * - ``cg_acq_job``
     - Job type, crossed with ``N`` at 1,024 and ``FFT_MAX_POINTS``, ``K``
       at 1 and 15, 1 and 64 bins, and abort
     - Acquisition testbench
     - planned
   * - ``cg_tic_request``
     - One-shot, periodic and ``TIC_NOW`` TICs, a refused third TIC, and a
       pending channel that stops
     - Time unit testbench
     - planned

4 Targets
=========

The targets of the requirements are listed in the following table with the
make target and test row that measure each. A figure is quoted in the
documents only once that row has measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Measured by
     - State
   * - Prompt correlation within 0.1 dB of a double-precision correlation of
       the same samples
     - ``make test``, row ``top_channel_prompt_accuracy``
     - Measured: 0.0315 dB worst over 16 epochs of two channels.
   * - Arctangent within 2^-12 cycle of double-precision atan2
     - ``make test``, row ``loop_atan_accuracy`` (planned)
     - Not measurable. The loop engine is not built and its fixed-point
       arithmetic is not specified.
   * - With 128 channels on L5/E5a and acquisition running, no ring overrun
       over 5 ms of samples and engine occupancy at most 80%, from the
       engine counters
     - ``make test``, row ``top_occupancy``
     - Measured without acquisition, which is not built: 58.5% on each of
       the two engines over 5 ms, and no overrun.
   * - A 41-bin, 16,384-point search sustains at least 1.8 samples per
       cycle
     - ``make test``, row ``acq_throughput`` (planned)
     - Not measurable. The acquisition engine is not built.
   * - At 42 dB-Hz (1 ms coherent, four noncoherent), at least 95% of 200
       seeded cases detected with code phase within one sample and Doppler
       within one bin, scored on the bit-exact model. The RTL matches the
       model on ten cases, and misses are printed.
     - ``make test``, rows ``acq_detection`` (model) and ``top_acq_match``
       (planned)
     - Not measurable. Neither the acquisition engine nor the model's
       acquisition path exists, and the fixed-point arithmetic of the
       transform is not specified yet.

5 Not covered yet
=================

The following is not covered by any test today.

* ``top_channel_deadline`` and ``top_overrun`` cannot compare with the
  channel model after a late command or a stop, because the model rolls back
  past records the scoreboard has already taken.
* The loop engine, the acquisition engine, the measurement and time unit and
  the adaptive notches are not built, and neither are their tests or the
  parts of the model they need.
* Ring errors, full rings and coalescing are checked only in ``tb_dma``.
  At the top, records reach the dump ring but no error is injected there.
* At the top, only ``top_register_map_small_build`` and the four
  ``top_channel_rate_split`` rows run builds other than the default.
* ``corr_ref.c`` and the channel model are two references for the same
  arithmetic, and no test compares them.
* The corner-case counts printed by ``tb_corr`` and ``tb_sched`` are not
  required to be non-zero, and the planned cover points do not exist yet.
* The throughput figures that ``tb_corr`` prints read signals inside the
  engine. They are informative and are not a check.
* No line, branch or cover-point figure has been recorded, and no formal
  proof has been written. ``make coverage`` is not part of CI.
* ``check_model.py`` and ``check_channel.py`` are not run by ``make test``
  or by CI.
* The gate-level runs (one top-level test on the synthesized netlist, and
  reset from unknown values with every control output known afterwards)
  have not been run.
