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
     - ``tb_top``, ``tb_acq_model``
   * - ``kg_channel.c``, ``kg_channel_dpi.sv``
     - Channel correlation: command entry checks and statuses, dumps,
       channel stops and TIC latches, with a double-precision prompt path
     - ``tb_top``, ``check_channel.py``
   * - ``kg_notch_model.c``
     - Adaptive notches of section 3.7
     - ``tb_top`` (``top_notch_*``)
   * - ``kg_loop_model.c``
     - Loop engine of section 6: CORDIC, discriminators, filters, C/N0
       estimate, lock detectors, bandwidth switching, Tong search and
       bump-jump, run on the records of the dump ring
     - ``tb_top`` (``top_loop_*``, ``top_stage_merge``), ``tb_loop_model``
   * - ``kg_acq_model.c``, ``kg_acq_dpi.sv``
     - Acquisition jobs of section 10: capture mixer and decimator,
       transforms with block floating point, spectrum cache, accumulation,
       peaks and records
     - ``tb_top`` (``top_acq_*``), ``tb_acq_model``
   * - ``kg_time_model.c``
     - Measurement and time unit of section 11: TIC generation, pending
       channels, latch and completion records, event tags and PPS
     - ``tb_top`` (``top_time_*``)

Two NumPy scripts check the model independently. ``check_model.py``
recomputes the front end, mitigation, histograms and LFSR codes from the
equations of the specification and measures the C/N0 of the synthesized
signal. ``check_channel.py`` recomputes the entry checks, seven directed
channels and two random channel sets over the three sub-bands, their TIC
latches, and the prompt against double precision. Each prints PASS or FAIL.
``make model`` runs both, outside CI, and fails if either reports a
mismatch. They are not part of ``make test``.
NumPy's FFT checks the model's transforms in ``acq_model_fft``, and the
design's transforms in the ``acq_fft_*`` rows.

Several units also have a reference of their own, written apart from the
model: ``dv/unit/corr/corr_ref.c`` for the correlator engine,
``dv/unit/loop/loop_ref.c`` for the loop engine, ``dv/unit/mitig/notch_ref.c``
for the notches, and the references inside ``tb_acq``, ``tb_acq_search`` and
``tb_time``. Each pair covers the same arithmetic, and no test compares the
two references with each other.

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
   * - ``tb_mitig_notch``
     - ``kg_mitig``
     - ``notch_ref.c``, and the lock, readback and depth targets of
       section 3.7
     - CW, swept and paired jammers, notch enables changed in traffic,
       restarts, random settings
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
       engine counters, starts swept across a sub-band's first completion,
       epochs that end on every block's last sample with their deferred
       reports, overruns, restarts and a full request queue
   * - ``tb_codemem``
     - ``kg_codemem``
     - Memory model in the testbench
     - Three or five clients with the load port writing
   * - ``tb_cmdq``
     - ``kg_cmdq``
     - Reference of the rules of sections 5.2 to 5.4, with a scheduler
       stand-in
     - Random pushes, a full queue, stops with commands queued, STARTs
       pushed before a stopped channel is retired, reset in mid-traffic, 16,
       32 and 128 channels
   * - ``tb_corr``
     - ``kg_corr`` with ``kg_replica``
     - ``corr_ref.c``
     - Random codes, modulations and tap offsets, rate, tap, slew and stop
       commands on random epochs, TICs, an overwritten block, long runs of
       epochs ending at a block end with their cost per block, START jobs
       held back one sample before such an end and TICs on that sample,
       timebase restart and core reset, four and eight lanes
   * - ``tb_loop``
     - ``kg_loop``
     - ``loop_ref.c``, and ``kg_loop_model.c`` in the directed filter tests
     - Dump, status and stop records of random channels in every mode,
       random ring and stage backpressure, core reset in traffic, 16 and 128
       channels, code sums that carry across the chunk boundaries at the
       largest code rate, the frequency-rate accumulator at its limit
   * - ``tb_loop_cordic``
     - ``kg_loop_cordic``
     - ``loop_ref.c``, and double-precision ``atan2``
     - Vectors over every octant and magnitude, and divisions
   * - ``tb_acq``
     - ``kg_acq_control_path``
     - Reference in the testbench (``tb_acq_ref.svh``)
     - Ring and raw captures, decimation, a capture that falls behind,
       snapshot transfers and loads, bad settings, aborts, resets, and an
       ABORT or restart at every cycle around the end of a search frame
   * - ``tb_acq_first_cycle``
     - ``kg_acq``
     - ``tb_acq_ref.svh`` for raw captures and the memory image for loads,
       record kinds, statuses and counts for builds and searches
     - START, START with ABORT, ABORT alone and START with a restart in the
       first cycle after resets of 1 to 6 cycles in mid-traffic, and ABORT
       or restart in the second cycle
   * - ``tb_acq_engine``
     - ``kg_acq``
     - Record kinds, statuses and counts checked in the testbench
     - A 41-bin, 16,384-point search timed by ``ACQ_CYCLES``, aborts
   * - ``tb_acq_fft``
     - ``kg_acq_fft_forward``, ``kg_acq_fft_inverse``
     - NumPy's FFT through ``acq_fft_cases.py``, with the error bounds of
       section 10.3
     - Impulses, tones, noise, wide and overflowing frames, gaps, size
       changes, ``clear``, largest sizes 4,096 to 16,384
   * - ``tb_acq_search``
     - Doppler mixer, spectrum product and build, cache, power,
       accumulator, peaks, replica
     - Reference in the testbench, and for built code spectra the
       transform of the C model
     - Doppler lists, cache slots, spectrum builds, accumulation with
       exponent alignment, aborts, replicas, code spectra built through
       the forward transform
   * - ``tb_time``
     - ``kg_time``
     - TIC, event and PPS references in the testbench
     - Events and bursts, PPS schedules, TIC rounding, pending channels,
       periodic TICs, resets of each domain, clock stops, 128 channels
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

Two testbenches check the model rather than the design. ``tb_loop_model``
measures the arctangent of ``kg_loop_model.c`` against ``atan2`` over every
octant (``loop_atan_accuracy``). ``tb_acq_model`` checks the model's
transform against NumPy (``acq_model_fft``) and scores its detection of
synthesized satellites (``acq_model_detection``, section 4).

1.3 Top-level testbench
-----------------------

The top-level testbench (``dv/top/tb_top.sv``) instantiates ``kg_top`` with
its default parameters, or the parameters a row sets. A test is chosen with
``+test=NAME`` and fails when any part of the testbench has counted an
error. The parts are listed in the following table.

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
   * - Ring scoreboards in the test files
     - Records of the dump, measurement, acquisition and snapshot rings
       compared with the channel, loop, time and acquisition models, and
       ``MIT_NOTCH_FREQ`` readings compared with the notch model
   * - ``tb_axil_checker``, ``tb_axi_checker``
     - Protocol assertions on the two AXI ports
   * - Port assertions in ``tb_top``
     - Interrupt outputs low in core reset, AGC words and PPS outputs low in
       ADC reset, and no unknown control output after either reset
   * - ``tb_watchdog``
     - Cycle limit of a test, 4,000,000 core cycles unless ``+watchdog``
       sets another

Every unit is in ``kg_top``, and every record source writes its ring
through the DMA into the memory model.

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
       window events and counts
   * - ``kg_mitig_notch_checker``
     - Sample spacing, one output per sample, settings taken only at a
       restart or a window end, a disabled notch holds its start state, the
       frequency moves by one step a sample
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
   * - ``kg_cmdq_record_fifo_checker``
     - Status records leave in order, room and counts kept, every push
       answered within a bound
   * - ``kg_codemem_checker``
     - One grant per cycle and fixed read latency
   * - ``kg_corr_checker``
     - Lanes in order, sample count follows the lanes, at most two jobs,
       dumps in epoch order, records held under backpressure
   * - ``kg_loop_checker``
     - Ports quiet in reset, records and stage writes held until taken, no
       unknown bits, one record taken in 32 cycles, no record taken for a
       locked channel or a used slot, one stage write per tracking or Tong
       dump, window closes spaced and at most two in flight
   * - ``kg_acq_control_checker``, ``kg_acq_capture_checker``
     - Job slot of the snapshot, records held until taken, whole frames,
       capture words never overrun the holding register
   * - ``kg_acq_fft_checker``
     - Input and output framing, size changes only into an idle transform,
       frames leave in order and within ``N / 2 + 160`` cycles, output
       exponent within the shifts of the frame
   * - ``kg_acq_doppler_checker``, ``kg_acq_spectrum_checker``,
       ``kg_acq_power_checker``, ``kg_acq_accum_checker``,
       ``kg_acq_peak_checker``, ``kg_acq_replica_checker``,
       ``kg_acq_cache_checker``
     - Sample ranges, frames whole and back to back, accumulator read and
       write in different banks, no frame after the last of a job, a scan
       only after its peak settled, a memory code never runs out of fetched
       words
   * - ``kg_time_checker``, ``kg_time_slots_checker``
     - Ring handshake, two live TICs at least the spacing apart, a TIC
       completes only when every pending channel has its record out, the
       PPS error changes only at an edge, a stopped channel has left
       active, a channel skipped as a late starter writes back no block at
       or before its TIC block
   * - ``kg_time_request_checker``
     - No TIC request lost, at most one timebase record waiting, always
       the latest
   * - ``kg_dma_checker``
     - AXI4 handshakes held, burst shape and 4 KB rule, at most eight reads
       and eight writes outstanding, write pointer moves only past OKAY
       responses or to its value modulo a new size, pointers inside the
       ring, quiet in reset
   * - ``kg_regs_checker``
     - AXI4-Lite handshakes held, one transaction at a time, response
       codes, error reads return zero, command and window handshakes

The replica generator has no checker of its own. It is checked through the
correlator engine.

1.5 Invariants
--------------

The invariants of the block are held by assertions and by bit-exact
comparison, as in the following table.

.. list-table::
   :header-rows: 1
   :widths: 38 32 30

   * - Invariant
     - Assertions
     - Tests
   * - Every sample of a channel's sub-band, from its start sample on, is
       correlated once per tap and in order
     - ``kg_corr_checker`` (lanes in order, count follows lanes)
     - ``corr_*`` against ``corr_ref.c``, ``top_channel_*`` against the
       channel model
   * - At most one engine holds a channel
     - ``kg_sched_checker`` (dispatch and write-back ownership)
     - ``sched_all_e4``, ``sched_all_e4_ch16``, ``sched_all_e4_ch128``,
       ``top_channel_rate_split_eng4``
   * - Code and carrier phase equal the start phase plus the sum of the
       applied rates
     - None
     - ``corr_*``, write-back state compared field by field, TIC latch
       records in ``top_time_tic_*``
   * - A command takes effect at the epoch it names or is rejected with a
       status
     - ``kg_cmdq_checker`` (stage epoch, one response per push)
     - ``cmdq_*``, ``sched_all_*``, ``top_channel_deadline``,
       ``top_queue_full``
   * - Dumps of a channel leave in epoch order, and their sample counts sum
       to the samples elapsed
     - ``kg_corr_checker`` and ``kg_sched_checker`` (epoch order)
     - ``corr_*``, ``sched_all_*``, ``top_channel_*``
   * - Every tracking or Tong dump gives exactly one loop stage write, and a
       channel is not dispatched while one is owed
     - ``kg_loop_checker`` (one stage write per dump)
     - ``loop_*``, ``sched_loop_present``, ``top_loop_*``,
       ``top_stage_merge``
   * - Every pending channel writes one latch record per TIC, and the
       completion follows them
     - ``kg_time_slots_checker``
     - ``time_tic_*``, ``top_time_tic_*``

1.6 Test runs
-------------

Each row of a test table gives a name, a file list, the testbench top, a
seed, the expected outcome (``pass`` or ``known-fail``), extra arguments and
flags. ``make test`` runs the rows of ``dv/tests.tsv``,
``dv/unit/*/tests.tsv`` and ``dv/top/tests.tsv`` in parallel, and
``make test TESTS=REGEX`` runs the rows whose names match.

A row with the flag ``random-state`` starts the flops of the design, or of
the module the flag names, from random values drawn from its seed, so that
no logic can rely on initial values. Every testbench has a cycle watchdog
that fails the run. The runner stops a run after 1,200 s of wall-clock time
(``TEST_TIMEOUT``) and reports TIMEOUT, and reports a run that does not
compile as BUILD-ERROR. Neither is a pass. A row marked ``known-fail`` stays
in the table and does not fail ``make test``. Two rows are marked so
today, and the README lists them.

1.7 Mutants
-----------

Deliberate one-line faults are kept in ``dv/mutants/mutants.tsv``.
``dv/mutants/draw.sh`` draws the lines of a unit with a fixed seed and picks
each fault from a fixed list of operators. ``make mutants`` applies each
joined row to a copy of the tree under ``build/mutants/`` and runs the
row's test, after that test has passed on the product tree. A mutant is
killed only when its test fails. A build error or a wall-clock time-out is
not a kill, while the cycle watchdog is one. The rows recorded in the table
today are counted in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 54

   * - Unit
     - Rows
     - Joined
     - Killed
     - Other outcomes
   * - ``dfe``
     - 3
     - 3
     - 3
     -
   * - ``ring``
     - 3
     - 3
     - 2
     - ``m006`` waived
   * - ``mitig``
     - 2
     - 2
     - 2
     -
   * - ``ingest``
     - 3
     - 3
     - 3
     -
   * - ``dma``
     - 2
     - 2
     - 2
     -
   * - ``regs``
     - 1
     - 1
     - 0
     - ``m015`` waived
   * - ``cmdq``
     - 2
     - 2
     - 2
     -
   * - ``sched``
     - 3
     - 3
     - 3
     -
   * - ``corr``
     - 3
     - 3
     - 3
     -
   * - ``replica``
     - 2
     - 2
     - 2
     -
   * - ``acq``
     - 3
     - 2
     - 2
     - ``m035`` not joined: it survived ``acq_fft_max4096_tone``, which
       checks against an error bound and not bit for bit
   * - ``time``
     - 2
     - 2
     - 2
     -
   * - ``loop``
     - 2
     - 2
     - 2
     -
   * - Total
     - 31
     - 30
     - 28
     - 2 waived, 1 not joined

Row ``m005`` changes a checker line rather than the design, because it was
drawn before the draw left checkers out. The table therefore holds 30 design
faults, the number the requirements ask for: 15 in control logic and 15 in
data. Of these, 27 are recorded as killed, 2 are waived and 1 is not joined.
The table allows at most two waived rows, and both are used (``m006`` and
``m015``), argued from the code and not proved by an equivalence tool.
``m035`` therefore needs a test that catches it, such as a bit-exact
transform test, or a proof that it is equivalent. Rows removed because they
did not build or their line went are recorded in the table's header. CI runs
``make mutants`` on the joined rows. The outcomes above are those recorded
in the table.

1.8 Formal proofs
-----------------

The properties that simulation misses most easily are proved with
SymbiYosys at small sizes: order, single ownership, records neither lost
nor duplicated, and progress within a bound. Each harness in ``formal/``
wraps one RTL module, starts it in reset and leaves its inputs free, apart
from the assumptions given below. A ``prove`` task is unbounded. A ``bmc``
task is bounded, and its depth is given. Each file also has a cover task,
which shows that the properties are reached. ``make formal`` runs every task
of every file, each task as a process of its own and up to ``NPROC`` at a
time, and fails on any result but a pass, so an undecided proof or a
time-out (3,600 s for one task) fails it. The proofs are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 19 20 39 22

   * - File
     - Module and size
     - Properties
     - Assumptions
   * - ``kg_fifo.sby``
     - ``kg_fifo``, 2, 3 and 4 entries
     - Count, no overflow or underflow, full throughput, two tagged words
       leave in order with their data, ports closed in reset
     - None
   * - ``kg_async_fifo.sby``
     - ``kg_async_fifo``, 4 entries, two free clocks
     - Two tagged words leave in order with their data, no overflow or
       underflow, Gray pointers step one bit, ports closed in reset
     - Each side leaves reset once, no clear
   * - ``kg_cdc_handshake.sby``
     - ``kg_cdc_handshake``, two free clocks
     - One pulse per accepted word with its data, one word in flight,
       delivery within a bound of destination edges, ports closed in reset
     - Each side leaves reset once
   * - ``kg_cmdq_links.sby``
     - ``kg_cmdq_links``, 3 lists of 4 entries (``prove``, k-induction) and
       of 8 entries (``bmc``, depth 10)
     - Every entry counted once, list ends owned by their list, a link
       never leaves its list
     - A take only with a free entry, a release only from a nonempty list,
       never both in one cycle
   * - ``kg_sched_pick.sby``
     - ``kg_sched_pick``, 16 channels, 4 engines
     - At most one engine holds a channel, a pick was ready and is not
       held, a channel that stays ready while nothing lags is picked before
       every other channel has been picked once
     - Picks only out of reset and while an engine is free
   * - ``kg_sched_dump_queue.sby``
     - ``kg_sched_dump_queue``, 3 sources, 2 entries, 2-bit records
     - Records leave in the order of their source handshakes, none lost or
       duplicated, one handshake a cycle, a waiting source taken after at
       most two other records
     - None
   * - ``kg_time_event.sby``
     - ``kg_time_event``, free FIFO ready
     - No write to a full FIFO, a drop counted only when the FIFO is full
       and saturating, event numbers running on through drops, every rising
       edge written or counted within two cycles and nothing else, the tag
       holding the count of its edge or the edge after, no tag or drop
       after four samples of a cleared enable
     - None
   * - ``kg_acq_accum.sby``
     - ``kg_acq_accum``, banks of 4 words, frames of 2 to 8,192 pairs in
       powers of two
     - No read and write of one bank in one cycle, one read and one write
       a cycle at most
     - Whole frames back to back, no input after the last frame, a start
       only while idle
   * - ``kg_loop.sby``
     - ``kg_loop``, 2 channels, ``bmc`` to depth 112
     - Records leave the ring port in the order they were taken, none lost
       or duplicated, each tracking or Tong dump answered by one stage write
       for its channel in the same order, both offered within 81 cycles of
       intake while no output has stalled
     - Dump, command and stop records name a channel of the build

The edge count of ``kg_time_event`` is checked only while the enable and the
count have been valid at every sample since reset and every pulse has lasted
two samples, because the specification allows a missed edge otherwise. In
``kg_loop`` the record fields that steer the engine are compared (kind,
band, channel, status and opcode), and the phase-lock flag, which the engine
rewrites, is left out. Records are taken every 32 cycles at most and reach
the ports 77 cycles later (the cover task reaches both handshakes in step
78), so the depth of 112 takes two records through both output ports, and
no slot is reused within it. The unbounded ``pdr`` engine had not finished
the loop engine after 30 minutes, and each step of the bounded proof past
112 took minutes. The channel assumption covers only the records that
select channel state, because other kinds pass through the engine as they
are and the loop testbench sends them with random channel fields, also
past the channels of a 16-channel build.

Each proved property is also written as a concurrent assertion that runs in
simulation. For the first five proofs of the table these are in the unit
checkers ``kg_fifo_checker``, ``kg_async_fifo_checker``,
``kg_cdc_handshake_checker``, ``kg_cmdq_checker`` and ``kg_sched_checker``.
The bank properties of the accumulator are ``a_bank_apart``, ``a_one_read``
and ``a_one_write`` of ``kg_acq_accum_checker``, which also asserts its
frame assumptions. The dump queue, event tagger and loop engine proofs
instantiate the checker modules of ``dv/checkers/``, whose properties are
clocked assertions of one expression, a form that the proof tool, the
simulator and Verilator accept, so the same text is proved and simulated.
A bind file beside each checker binds it into its unit, and
``kg_acq_accum_start_checker`` checks the start assumption of the
accumulator. Each unit has its own list (``dv/checkers/sched.f``,
``time.f``, ``loop.f`` and ``acq.f``), which the file lists of its unit
testbenches name, and ``dv/checkers/checkers.f`` names all four for the
top-level testbench and the coverage models.

Each new proof was also run on copies of the tree with a planted fault,
and failed on each: a grant mask and a data select of the dump queue, a
drop counted with room in the FIFO, a write to a full FIFO and a lost edge
detector in the event tagger, the bank of the accumulator's write, and the
channel of the loop engine's stage write taken from the ring pointer.

The results are listed in the following table, as measured by
``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - File
     - Tasks and bounds
     - Result
   * - ``kg_fifo.sby``
     - ``prove`` at 2, 3 and 4 entries (``abc pdr``), cover to step 24
     - Pass
   * - ``kg_async_fifo.sby``
     - ``prove`` (``abc pdr``), cover to step 40
     - Pass
   * - ``kg_cdc_handshake.sby``
     - ``prove`` (``abc pdr``), cover to step 40
     - Pass
   * - ``kg_cmdq_links.sby``
     - ``prove`` at 4 entries (k-induction, ``smtbmc``), ``bmc`` at 8
       entries to depth 10 (``abc bmc3``), cover to step 24
     - Pass
   * - ``kg_sched_pick.sby``
     - ``prove`` of ownership and of fairness (``abc pdr``), cover to step
       40
     - Pass
   * - ``kg_sched_dump_queue.sby``
     - ``prove`` (``abc pdr``), cover to step 24
     - Pass
   * - ``kg_time_event.sby``
     - ``prove`` (``abc pdr``), cover to step 24
     - Pass
   * - ``kg_acq_accum.sby``
     - ``prove`` (``abc pdr``), cover to step 40
     - Pass
   * - ``kg_loop.sby``
     - ``bmc`` to depth 112 (``abc bmc3``), cover to step 85
     - Pass (see below)

In a run of ``make formal`` with ``NPROC=3``, every task passed, in 1,045 s
of wall-clock time and 1,474 s of processor time, while the machine carried
a load of about 40 on its eight cores. That run still took three files at a
time with two tasks each, and the script was edited while it ran, so its
exit status is not a result. The loop engine's cover task took 1,077 s and
its ``bmc`` task 482 s, and every other task took under 180 s, so the cover
task sets the time of the target. ``kg_loop`` then came to instantiate
``kg_clear_tree``, which the harness lacked, so it no longer elaborated.
With the file added, ``make formal`` was run again with ``NPROC=1``, and
the loop engine's ``bmc`` task passed to depth 112 in 487 s. That run was
stopped in the loop engine's cover task, to free its job for coverage, so
that cover task and the other files were not proved again on this tree.

1.9 Run time in CI
------------------

CI runs ``make lint test elab coverage formal mutants``. The times known of
each target are listed in the following table, with the share of a CI run
estimated for eight quiet cores from processor time. The figures of
coverage and the proofs were taken with three jobs while the machine
carried a load of 40 to 65 on its eight cores, so their wall-clock times are
far above what a quiet machine gives, and processor time is the measure.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Target
     - Measured
     - Share of a CI run on eight cores
   * - ``lint``
     - 55 s, 102 s of processor time
     - 1 minute
   * - ``test``
     - About 7,750 s of row time, the sum over the rows of the shortest
       passing run of each in the runner's logs; the top-level rows take
       7,020 s of it
     - About 16 minutes
   * - ``elab``
     - 2 s
     - Under a minute
   * - ``mutants``
     - 105 s, 247 s of processor time
     - 2 minutes
   * - ``coverage``
     - About 1,800 s of processor time to build the 30 models from scratch
       (the top-level model 304 s of it, each model at ``-O1`` but
       ``tb_acq``), and 1,064 s to run the 171 rows
     - About 7 minutes
   * - ``formal``
     - 1,474 s of processor time, of which the loop engine's cover task
       took 1,077 s of wall-clock time and its ``bmc`` task 487 s of
       processor time
     - About 18 minutes, the loop engine's cover task, beside which every
       other task fits

A whole ``make ci`` on a clean clone with an empty home folder took 2,456 s
(41 minutes) on this tree's RTL, on eight cores with no other run beside it.
In it the 392 test rows passed, coverage ran its 204 rows on 32 models, 29
of the 31 mutants were killed and the two waived ones (m006, m015)
survived as their waivers state, and the 22
proof tasks passed, so the half hour is not met.

1.10 Gate-level runs
--------------------

``make gates`` synthesizes the ``layout`` build of ``kg_top`` (32 channels,
one engine, eight lanes, 4,096 points), which is the build that the layout
flow takes, and then runs three simulations of the netlist. It is not part
of CI. ``make gates-sim`` repeats the simulations on the netlist of the last
``make gates``, and ``SYNTH_THREADS`` sets the threads of synthesis.

The netlist is simulated with the cell models of the ASAP7 platform and the
RAM macro models of ``rtl/common/macros``. Specify blocks are left out, so
the cells have no delay, and no two-state option is given, so every
register starts unknown. The bound checkers are not compiled, because they
bind into RTL instances that the netlist does not have. The netlist has no
parameters, so its module is renamed ``kg_top_netlist`` and
``dv/top/tb_gates_top.sv`` stands in for ``kg_top``. The stand-in takes the
parameters of the testbench and stops elaboration with an error when they
differ from the synthesized build.

The runs are described in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 27 55

   * - Run
     - Testbench
     - Checks
   * - ``top_register_map``
     - ``tb_top`` (``dv/top/tb_gates.f``), with the seed and arguments of
       its row in ``dv/top/tests.tsv``
     - The expected values of the test itself. The testbench reaches the
       design through its ports only, and no test file names a signal
       inside ``kg_top``.
   * - Reset from unknown values
     - ``tb_gates_reset`` (``dv/top/tb_gates_reset.f``), seed 1
     - Both resets are asserted from time 0, ``core_rst_n`` for 20 core
       cycles and ``adc_rst_n`` for 6 ADC cycles. From the second edge of
       each reset, the outputs that section 2.3 of the specification names
       hold their reset levels. After each release, the 34 core-domain and
       4 ADC-domain control outputs listed in the testbench must be known
       in the middle of every cycle, for at least 600 core and 100 ADC
       cycles. A read of ``ID`` is presented on the first rising edge after
       the core release and must return 0x4B470100 with OKAY. Reads of
       ``BUILD`` and a write and read-back of ``SCRATCH`` follow. Before the
       first clock edge at least one control output must be unknown, which
       shows that the run started from unknown values.
   * - Reset and command pushes
     - ``tb_gates_reset`` with ``+commands``, seed 1
     - The checks of the reset run, with every window word of channel 5
       written and three commands pushed after the register accesses (a
       START and two CODE_RATE commands for channel 5, which wait in the
       queue). Each push must be answered with OKAY, since the queue is not
       full.

The control outputs are the AXI4-Lite ready, valid and response signals,
the AXI4 manager valid and ready signals with every AW and AR field other
than the address, ``wstrb`` and ``wlast``, the four interrupts, both AGC
words, ``pps_out`` and ``pps_qerr_valid``. Addresses, write and read data
and ``pps_qerr`` are not checked.

The results of ``make gates`` on this tree, with ``SYNTH_THREADS=2`` on a
shared machine, are given in the following table. The whole target took
537 s.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Step
     - Result
     - Wall-clock time
   * - Synthesis of the ``layout`` build
     - 756,677 cells, 179,004 of them registers
     - 483 s
   * - ``top_register_map`` on the netlist
     - Passed
     - 29 s
   * - Reset from unknown values
     - Passed. 15 of the 38 control outputs were unknown before the first
       edge, and 719 core and 100 ADC cycles were checked after the
       releases.
     - 11 s
   * - Reset and command pushes
     - Failed on that netlist. The first push was answered with OKAY. On
       the second, ``s_axil_bvalid``, ``s_axil_bresp`` and ``s_axil_rresp``
       became unknown in core cycle 94 and stayed unknown.
     - 10 s

The command-push failure had two causes. The command queue read channel
records and FIFO words that had never been written, and kept pipeline
registers without a reset, in its control path. The simulator's RTL run
hid this by taking the else branch of an unknown condition. That was fixed,
and the queue's checker now asserts its control signals known. The second
cause was the testbench pushing a START for a channel whose configuration
it had never written, which the specification now forbids (section 4.2);
the testbench writes the window first. On a netlist synthesized after the
fix, ``make gates-sim`` passed all three runs, the command pushes in 7 s.

Two further rows of ``dv/top/tests.tsv`` were run by hand on an earlier
netlist of the same build, outside the target. ``top_sample_stats`` passed
after about 36 minutes. ``top_resets`` failed on the tb_top assertion of
known control outputs, for the same command-queue cause. It was not rerun
on a later netlist.

2 Test plan
===========

2.1 Features
------------

The features of the specification are listed by section in the following
table, with the rows that cover them. A name ending in ``*`` stands for every
row that begins with it. The names in the last column are tests still
planned, which do not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 8 26 44 22

   * - Section
     - Feature
     - Tests today
     - Tests planned
   * - 2.1
     - Build parameters at their ends
     - ``regs_smallest``, ``regs_largest``, ``cmdq_channels16``,
       ``sched_all_e1_ch16``, ``sched_all_e4_ch16``, ``sched_all_e4_ch128``,
       ``ring_engines1``, ``ring_engines4``, ``corr_random_l4_*``,
       ``loop_random_ch16``, ``time_all_ch128``, ``acq_all_fft4096``,
       ``acq_fft_max4096_*``, ``acq_fft_max16384_*``,
       ``top_register_map_small_build``, ``top_channel_rate_split_ch16``,
       ``top_channel_rate_split_eng1``, ``top_channel_rate_split_eng4``,
       ``top_channel_rate_split_lanes4``, ``top_loop_mid_group_lanes4``,
       ``top_acq_search_l1_fft4096``, ``top_acq_errors_fft4096``
     -
   * - 2.2
     - AXI4-Lite and AXI4 protocol, constant fields, IDs, 4 KB rule,
       outstanding limits
     - Every ``top_*`` row (protocol checkers), ``regs_*``, ``dma_*``,
       ``top_load``, ``top_ring_full``
     -
   * - 2.3
     - Each reset alone, in mid-traffic, and an access in the first cycle
       after it ends
     - ``top_resets``, ``top_resets_channels``, ``top_sample_restart``,
       ``top_loop_reset``, ``top_acq_resets``, ``top_time_resets``,
       ``regs_*``, ``ingest_resets*``, ``dma_seed*``, ``dma_reset_*``,
       ``cmdq_seed*``, ``corr_restart_*``, ``loop_reset``, ``acq_reset``,
       ``time_resets*``, ``mitig_random_*``, ``dfe_seed*``,
       ``common_async_fifo_*``, ``common_cdc_handshake_*``
     -
   * - 3.1, 3.2
     - ADC codes and the 64-bit receiver count
     - ``ingest_stream``, ``ingest_carry``, ``ingest_ratios*``,
       ``top_sample_stats``, ``top_clock_stop``
     -
   * - 3.3
     - Timebase restart, restart count and opening bound
     - ``ingest_resets*``, ``ingest_enable*``,
       ``ingest_restart_short_reset``, ``ingest_adc_reset_one_edge``,
       ``ingest_all_random``, ``top_sample_restart``, ``top_resets``,
       ``top_resets_channels``
     -
   * - 3.4
     - Clock-stop watchdog
     - ``ingest_clock_stop``, ``top_clock_stop``, ``top_interrupts``,
       ``time_clock_stop``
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
     - ``mitig_random_*``, ``mitig_random_state``, ``top_sample_stats*``,
       ``top_notch_pulsed``
     -
   * - 3.7
     - Adaptive notches: arithmetic, lock time, readback and depth
     - ``mitig_notch_*``, ``top_notch_cw``, ``top_notch_sweep``,
       ``top_notch_pair``, ``top_notch_pulsed``
     -
   * - 3.8
     - Sample rings, block slots and the intact window
     - ``ring_engines1``, ``ring_engines2``, ``ring_engines4``,
       ``ring_random_state``, ``top_overrun``, ``top_overrun_seed7``
     -
   * - 3.8
     - A channel reads only complete blocks
     - ``top_channel_start_lanes`` (starts three blocks ahead of the
       newest sample), ``corr_*`` and ``top_channel_*`` (every dump against
       its reference)
     - A test that checks the wait itself
   * - 4.1, 4.2
     - Channel life cycle, configuration words, refused STARTs
     - ``sched_all_*``, ``cmdq_*``, ``top_channel_window_start``,
       ``top_channel_g1_min_epoch``
     -
   * - 4.3 to 4.6
     - LFSR and memory codes, secondary codes, modulations, taps, carrier
       wipe-off and accumulators
     - ``corr_random_*``, ``corr_memory_*``, ``corr_random_state_*``,
       ``top_channel_bands``, ``top_channel_prompt_accuracy``
     -
   * - 4.7
     - Start on any lane, in the future or in the past, lengthened first
       epoch
     - ``corr_random_*``, ``sched_all_*``, ``top_channel_start_lanes``,
       ``top_channel_start_lanes_random_state``,
       ``top_channel_g1_min_epoch``
     -
   * - 4.8
     - Epoch-boundary updates, last push wins
     - ``corr_random_*``, ``sched_all_*``, ``sched_loop_present``,
       ``cmdq_*``, ``top_channel_rate_split*``, ``top_channel_block_end``,
       ``top_stage_merge``, ``top_loop_mid_group*``
     -
   * - 4.9
     - Code slew and lengthened epochs
     - ``corr_random_*``, ``sched_all_*``, ``top_channel_slew_wrap``
     - ``top_slew_backward_bit_grid``
   * - 4.10
     - Stop and retirement of queued commands
     - ``corr_random_*``, ``sched_all_*``, ``cmdq_*``,
       ``top_channel_queue_retire``, ``top_queue_full``
     -
   * - 4.11
     - Overrun
     - ``corr_overrun_l8``, ``corr_overwrite_*``, ``sched_all_*``,
       ``top_overrun``, ``top_overrun_seed7``, ``top_ring_full``,
       ``top_random_mix_overrun``
     - ``top_overcommit``
   * - 4.12
     - Order of dumps and status records
     - ``corr_*``, ``sched_all_*``, ``cmdq_*``, ``top_channel_*``
     -
   * - 5.1, 5.2
     - Command format and entry checks
     - ``cmdq_*``, ``regs_seed*``, ``top_interrupts``, ``top_ring_error``
     - ``top_commands``
   * - 5.3, 5.4
     - Outcomes, queue depth, ``CMD_LEVEL`` and ``CMD_REFUSED``
     - ``cmdq_*``, ``top_interrupts``, ``top_channel_deadline*``,
       ``top_queue_full``
     -
   * - 6.1, 6.2
     - Loop records, order, mode entry and loop state from status records
     - ``loop_random_*``, ``loop_bypass``, ``top_loop_dump_disabled``,
       ``top_stage_merge``
     -
   * - 6.3, 6.4
     - CORDIC and discriminators
     - ``loop_cordic_atan``, ``loop_discriminators``,
       ``loop_atan_accuracy`` (model)
     -
   * - 6.5 to 6.7
     - Loop filters, C/N0 estimate, lock detectors, bandwidth switching
     - ``loop_filters``, ``loop_saturation``, ``loop_code_carry``,
       ``loop_rate_limit``, ``loop_bandwidth``, ``top_loop_pull_in``,
       ``top_loop_cn0_steps``
     -
   * - 6.8, 6.9
     - Tong search and bump-jump, with the hold-off epoch
     - ``loop_tong``, ``loop_bump``, ``top_loop_tong``, ``top_loop_bump``
     -
   * - 6.10 to 6.12
     - Open and bypass modes, updates, reset, stop and restart
     - ``loop_bypass``, ``loop_reset``, ``loop_random_state``,
       ``top_stage_merge``, ``top_loop_reset``, ``top_loop_rate_command``,
       ``top_epoch_end_loop*``
     -
   * - 6
     - Loop engine rate of one record every 32 cycles
     - ``loop_throughput``, ``top_loop_occupancy``
     -
   * - 7.1, 7.2
     - Ring pointers, full ring, errors, discards, re-enable, interrupt
       coalescing
     - ``dma_*``, ``top_ring_full``, ``top_ring_error``,
       ``top_random_mix_ring_error``
     -
   * - 7.3 to 7.5
     - Record header, dump, status and channel-stop records
     - ``corr_*``, ``cmdq_*``, ``sched_all_*``, ``top_channel_*``
     -
   * - 7.6
     - Measurement records
     - ``corr_*`` (engine latch record), ``time_*``, ``top_time_*``
     -
   * - 7.7, 7.8
     - Acquisition and snapshot records
     - ``acq_*``, ``top_acq_search_*``, ``top_acq_raw_capture``,
       ``top_acq_errors*``
     -
   * - 8.1 to 8.10
     - Access rules, reset values and access types of every register
     - ``top_register_map*``, ``regs_*``
     -
   * - 8.4
     - Engine busy and total counters
     - ``sched_all_*``, ``regs_*``, ``top_occupancy``
     -
   * - 8.6, 8.7
     - Channel window and loop bandwidth table
     - ``sched_all_*``, ``regs_*``, ``top_channel_window_start``,
       ``top_loop_cn0_steps``
     -
   * - 8.8
     - Acquisition registers held while a job runs
     - ``regs_*`` (job stand-in), ``acq_errors``, ``top_acq_errors``
     -
   * - 8.10
     - Code-memory and snapshot loads, load errors
     - ``dma_*``, ``top_load``, ``top_resets``, ``top_ring_error``,
       ``acq_snapshot``
     - ``top_codemem_load``
   * - 9
     - Interrupt sources, mask, W1C and outputs
     - ``top_interrupts``, ``regs_*``, ``dma_*``
     -
   * - 10.1, 10.2
     - Jobs, ring and raw captures, mixer and decimator
     - ``acq_capture``, ``acq_decim``, ``acq_overrun``, ``acq_snapshot``,
       ``top_acq_raw_capture``, ``top_acq_search_*``
     -
   * - 10.3
     - Transforms, block floating point, error bound
     - ``acq_fft_*``, ``acq_model_fft`` (model)
     -
   * - 10.4, 10.5
     - Doppler bins, code spectra and cache slots, accumulation and peaks
     - ``acq_search_*``, ``acq_engine_*``, ``top_acq_search_*``,
       ``top_acq_handover``
     -
   * - 10.6, 10.7
     - Snapshot transfers, abort, restart and errors
     - ``acq_snapshot``, ``acq_errors*``, ``acq_reset``,
       ``acq_engine_abort``, ``acq_search_abort``, ``top_acq_errors*``,
       ``top_acq_resets``
     -
   * - 10
     - Search throughput and detection
     - ``acq_engine_throughput*``, ``top_acq_throughput``,
       ``acq_model_detection``
     - ``top_acq_match``
   * - 11.1
     - TIC generation, spacing, periodic TICs and refusal
     - ``time_tic_rounding``, ``time_tic_periodic``, ``time_all_*``,
       ``top_time_tic_periodic``
     -
   * - 11.2 to 11.4
     - Pending channels, latched state and record order
     - ``time_tic_pending``, ``corr_*`` (latch at a TIC sample on any
       lane), ``top_time_tic_common``, ``top_time_tic_mid_block``,
       ``top_time_tic_late_start``, ``top_time_tic_stop_pending``
     -
   * - 11.5, 11.6
     - Event tags and PPS
     - ``time_events``, ``time_event_burst``, ``time_pps``,
       ``top_time_event``, ``top_time_pps``
     -
   * - 11.7
     - Resets, restarts and clock stop of the time unit
     - ``time_resets``, ``time_clock_stop``, ``top_time_resets``
     -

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
     - ``cmdq_*``, ``top_channel_deadline``, ``top_channel_deadline_seed5``
     - ``top_commands``
   * - Push to a full queue
     - ``cmdq_*``, ``top_interrupts``, ``top_queue_full``
     -
   * - Push to a full queue of a command that would fail its entry checks
     - ``cmdq_*``, whose reference applies the full test first, and
       ``top_meet_ring_queue`` at the top
     -
   * - Two pushes for one channel
     - ``cmdq_*``
     -
   * - A channel stops with commands queued
     - ``cmdq_*``, ``sched_all_*``, ``top_channel_queue_retire``,
       ``top_queue_full``
     -
   * - Full ring, and ``FULL`` in the error state
     - ``dma_*``, ``dma_full_error``, ``top_ring_full``
     -
   * - Records for a ring that firmware has disabled
     - ``dma_*``, ``top_meet_ring_queue`` (the dump ring held 36,000
       cycles), ``top_queue_status_drain``
     -
   * - AXI error on a ring write, and re-enable
     - ``dma_*``, ``top_ring_error``
     -
   * - ``ENABLE`` = 1 written to an enabled ring, or meeting a write error
     - ``top_meet_ring_queue`` (writes to an enabled ring)
     - ``dma_*`` case meeting a write error
   * - A channel whose next block is still being written
     - ``top_channel_start_lanes``, ``corr_*``, ``top_meet_ring_queue``
       (starts inside the block being written)
     -
   * - Core reset during an AXI4 burst
     - ``dma_*``, ``top_resets``, ``top_resets_channels``
     -
   * - ADC reset or ``ENABLE`` cleared while channels run
     - ``sched_all_*``, ``corr_restart_*``, ``top_resets_channels``,
       ``top_queue_full``
     - ``top_timebase_channels``
   * - Channel-window write to an active channel
     - ``sched_all_*``, ``regs_*``, ``top_channel_window_start``
     -
   * - Code-memory load into words an active channel uses
     - ``sched_codemem*`` (load writes between client reads)
     - ``top_codemem_load``
   * - A read and a write of one register in one cycle
     - ``regs_*``, ``top_register_map*``
     -
   * - A source event and the W1C of its bit in one cycle
     - ``regs_*``
     -
   * - A TIC with two TICs pending, ``TIC_NOW`` with an armed TIC, two TICs
       closer than 8,192 counts
     - ``time_tic_periodic``, ``time_all_*``, ``top_time_tic_periodic``
     -
   * - A START near a TIC, a channel that starts after a TIC sample, a
       pending channel that stops before latching
     - ``time_tic_pending``, ``top_time_tic_late_start``,
       ``top_time_tic_stop_pending``
     -
   * - A ``PPS_STEP`` less than 16 counts before an edge, event and PPS
       FIFOs full
     - ``time_pps``, ``time_event_burst``, ``top_time_pps``,
       ``top_time_event``
     -
   * - ``ACQ_CTRL.START`` while a job runs, ``ABORT`` or a restart as a job
       ends
     - ``acq_errors*``, ``acq_engine_abort``, ``top_acq_errors*``
     -
   * - Snapshot loads that meet a job, and a ``LOAD_CTRL`` start during a
       snapshot-from-memory job
     - ``acq_snapshot`` (a firmware load running when a snapshot-from-memory
       job starts)
     - Direct loads into samples a job reads or writes

2.3 Corner cases
----------------

The corner cases named in the requirements are listed in the following
table. The corner-case counts that ``tb_corr`` and ``tb_sched`` print at
the end of a run (epoch ends per lane, TICs per lane, slews, rate
boundaries, stops by reason) are not required to be non-zero, so a seed
that misses a case still passes.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Case
     - Tests today
     - Tests planned
   * - An epoch ending mid-group on the epoch a rate command names
     - ``corr_random_*``, ``corr_memory_*``, ``corr_random_state_l8``,
       with rate commands on random epochs whose ends fall on any lane.
       ``top_channel_rate_split*`` at the top, and ``top_loop_mid_group*``
       with loop rates.
     - Cover point ``cg_epoch_end``
   * - A slew across the primary and secondary code wrap
     - ``corr_random_*``, with slews of whole code lengths plus a fraction,
       primary codes from 3 chips and secondary codes up to 128 chips.
       ``sched_all_*``, with slews in both directions on minimum-length
       epochs. ``top_channel_slew_wrap`` at the top.
     - ``top_slew_backward_bit_grid``, cover point ``cg_slew``
   * - A TIC inside a half-processed block
     - ``corr_random_*``, with the TIC sample anywhere in the first six
       blocks of a channel, and ``corr_tic_edges_*`` on the first and last
       word of a block on every lane. ``top_time_tic_mid_block``, with TICs
       while the engines hold the channels, and ``top_random_mix_tic``.
     - Cover point ``cg_tic``
   * - Overcommitted channels forcing overrun
     - ``corr_overrun_l8``, ``corr_overwrite_*`` (a block overwritten while
       it is read), ``sched_all_*``, ``top_overrun``, ``top_overrun_seed7``
       (one engine of four lanes), ``top_ring_full``,
       ``top_random_mix_overrun``
     - ``top_overcommit``
   * - The ADC clock stopping and restarting
     - ``ingest_clock_stop``, ``time_clock_stop``, ``top_clock_stop``,
       ``top_interrupts``, ``top_time_event``, ``top_time_pps``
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
that cover each finding today, under the names they now have, are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 8 34 58

   * - No.
     - Test named in the review
     - Rows today
   * - 1
     - ``acq_throughput``
     - ``acq_engine_throughput``, ``top_acq_throughput``
   * - 2
     - ``top_stage_merge``
     - ``sched_all_*``, ``sched_loop_present``, ``top_stage_merge``
   * - 3
     - ``top_tic_late_start``
     - ``top_time_tic_late_start``, ``time_tic_pending``
   * - 4
     - ``ring_slot_tag``, ``top_overrun``
     - ``ring_engines*``, ``corr_overrun_l8``, ``sched_all_*``,
       ``top_overrun``, ``top_overrun_seed7``
   * - 5
     - ``sched_slew``, ``top_slew_wrap``
     - ``sched_all_*``, ``corr_random_*``, ``top_channel_slew_wrap``
   * - 6
     - ``sched_four_engine_pick``
     - ``sched_all_e4``, ``sched_all_e4_seed6``, ``sched_all_e4_ch16``,
       ``sched_all_e4_ch128``
   * - 7
     - ``top_queue_retire``
     - ``cmdq_*``, ``sched_all_*``, ``top_channel_queue_retire``,
       ``top_queue_full``
   * - 8
     - ``top_codemem_load``
     - ``sched_codemem*``, ``top_load``
   * - 9
     - ``top_slew_backward_bit_grid``
     - ``sched_all_*`` (backward slews), ``corr_random_*``,
       ``top_channel_slew_wrap``
   * - 10
     - ``top_tic_carrier_cycles``
     - ``corr_*`` (whole carrier cycles in write-back and latch records),
       ``top_time_tic_common``, ``top_time_tic_mid_block``
   * - 11
     - ``ingest_restart_short_reset``
     - ``ingest_restart_short_reset``
   * - 12
     - ``top_g1_short_epoch``
     - ``corr_random_*``, ``sched_all_*``, ``top_channel_g1_min_epoch``
   * - 13
     - ``loop_tong_dismiss``
     - ``loop_tong``, ``top_loop_tong``
   * - 14
     - ``top_tic_common_sample``
     - ``top_time_tic_common``

2.5 Cases at the ports
----------------------

The cases in the following table were run at the ports of the block against
this specification, and each has rows of its own.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Case
     - Rows
   * - Commands naming epochs across the 2^32 wrap
     - ``cmdq_epoch_wrap``, ``cmdq_epoch_wrap_channels16``,
       ``sched_epoch_wrap``, ``top_channel_epoch_wrap``
   * - A restart soon after a START's push
     - ``sched_restart_start``, ``top_channel_restart_start``,
       ``top_queue_held_restart``
   * - Pushes behind a held dump ring
     - ``cmdq_held_status``, ``cmdq_held_status_channels16``,
       ``top_queue_ring_held``, ``top_queue_ring_held_ch16``
   * - A search behind a held acquisition ring
     - ``acq_engine_ring_hold``, ``top_acq_ring_hold_r1``,
       ``top_acq_ring_hold_r3``, ``top_acq_ring_hold_r7``
   * - A restart while engines are mid-block after a dump
     - ``sched_restart_cut``, ``sched_restart_cut_jobs2_e2``,
       ``top_channel_restart_mid_block``
   * - A restart or overrun after an epoch that ends on a block's last
       sample
     - ``top_epoch_end_restart``, ``top_epoch_end_overrun``, their
       ``_layout`` and second-seed rows, and ``top_overrun``
   * - Tracking and Tong channels whose epochs end on a block's last sample,
       with rate commands at the loop's epochs, loop slews, a restart after
       such an epoch end and STOPs at one
     - ``top_epoch_end_loop``, ``top_epoch_end_loop_layout``,
       ``top_epoch_end_loop_seed479``
   * - Commands for c + 1 to c + 4 pushed at random delays after block
       completions, STOPs, ring holds, overruns and restarts, with every
       epoch ending on a block's last sample
     - ``top_aligned_commands``, ``top_aligned_commands_layout``,
       ``top_aligned_commands_seed499``
   * - Engine occupancy with every epoch ending on a block's last sample,
       against the same channels with every epoch ending mid-block
     - ``top_occupancy_aligned``, ``top_occupancy_aligned_layout``,
       ``top_occupancy_aligned_acq``, ``corr_block_cost_l8``,
       ``corr_block_cost_l4``
   * - A START that becomes active in the cycles around its sub-band's
       first block completion in the timebase
     - ``sched_start_first``, ``sched_start_first_e2_ch128``,
       ``top_start_first_block``, ``top_start_first_block_seed499``,
       ``top_start_first_block_layout``
   * - Restarts behind a held measurement ring
     - ``time_timebase_held``, ``time_timebase_held_random``,
       ``top_time_restart_held``
   * - ``RING_SIZE`` written smaller
     - ``dma_resize1``, ``dma_resize2``, ``top_acq_ring_resize``
   * - ABORT or restart with bin results waiting
     - ``acq_engine_abort_waiting``, ``acq_engine_abort_final_scan``,
       ``top_acq_hold_abort_r1``, ``top_acq_hold_abort_r3``
   * - ``TIC_NOW`` writes back to back, and quick re-arms
     - ``time_tic_now_burst``, ``time_tic_arm_replace``,
       ``top_time_tic_burst``
   * - A ``TIC_NEXT_HI`` write swept across a restart
     - ``top_time_arm_restart``, ``top_time_arm_restart_seed367``
   * - 256 waiting status records drained, and stop records behind waiting
       status records for a STOP and an overrun at the first dispatch
     - ``top_queue_status_drain``, ``top_stop_order_held``
   * - A START and other commands pushed after a channel's stop record and
       before its queued commands are retired
     - ``cmdq_stop_idle``, ``cmdq_stop_idle_channels16``,
       ``top_start_after_stop``, ``top_start_after_stop_layout``,
       their second-seed rows, ``top_push_after_stop``,
       ``top_push_after_stop_layout``

In ``top_epoch_end_loop``, 13 L5/E5a channels run in tracking or Tong mode
on noise. Channels at 0.5 chip a sample with 512-chip and 1,024-chip epochs
from a block start end an epoch on a block's last sample again and again,
because their bandwidth entry has no DLL gain and their aiding word is zero,
so the loop keeps the code rate. Two channels with 1,170-sample epochs from
586 samples into a block end their third epoch on a block's last sample. A
Tong channel with a step of -128 chips is dismissed on every counted dump,
and each dismissal moves its grid by 256 samples. Three channels of random
length and code rate use an entry with DLL gains, one of them in Tong mode
with a short step. One of them and a channel of 2,048-sample epochs bump.
CARRIER_RATE and CODE_RATE commands name the epochs of loop updates and the
epochs after them. The first run ends in a restart 3,000 to 9,000 cycles
after the block that ends the third 1,170-sample epoch completes, and the
second in STOPs, those of the 1,170-sample channels at the end of their
third epoch. Every record is compared with the channel model and the loop
model, and each stop record must name the epoch after the channel's newest
dump and a next sample as section 7.5 of the specification gives it. The
test fails unless a loop rate and a loop slew follow an epoch that ends a
block, a bump slews, and a command meets a loop rate that it drops.

3 Coverage closure
==================

3.1 Line and branch coverage
----------------------------

Line and branch coverage is measured with Verilator, because the simulator
counts none. The testbenches of ``make test`` build under Verilator with the
unit checkers, the checkers of ``dv/checkers/`` and the cover modules of
``dv/cover/``, and the testbench and model files are left out of the counts
(``dv/coverage.vlt``). ``make coverage`` builds one model for each testbench
and parameter set, runs the rows on it, merges their data and prints, for
each unit folder of ``rtl/``, the lines and branches hit against the target
of 90%, then every line and branch missed, then the cover points of section
3.2. Checker and bind files and the RAM macro models are not counted, and a
unit with a file that no model elaborates falls short of the target. Each
exclusion is a file, a line range and a reason in
``dv/coverage_exclusions.txt``, and an exclusion that matches nothing fails
the run.

The rows that ``make coverage`` runs are a subset of the test tables, chosen
to fit CI, as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Rows
     - Run
     - Reason
   * - Unit rows of the first parameter set listed for their testbench
     - Yes
     -
   * - Rows of ``tb_cmdq`` of every parameter set
     - Yes
     - Only a build of fewer than 128 channels can give BAD_CHANNEL, which
       ``cg_status`` counts.
   * - Unit rows of the other parameter sets (``param:`` overrides)
     - No
     - Each parameter set is a model of its own, about a minute of
       processor time to build.
   * - Rows of ``tb_acq_model``
     - No
     - The testbench checks the reference model and holds no RTL.
   * - Rows of ``tb_top`` that ``COVERAGE_TOP_ROWS`` in the Makefile
       names
     - Yes
     -
   * - Other rows of ``tb_top``
     - No
     - The model of the top-level testbench runs two to ten times slower
       than the simulator, and the other rows take one to four minutes in
       the simulator.
   * - ``known-fail`` rows
     - No
     - A failing run writes no coverage data.

Verilator inlines every task and function into the process that calls it.
The top-level testbench then becomes one function of some 190 MB of C++,
which took 11 minutes to generate, and its compile was stopped after 34
minutes of processor time and 5 GB. Its model is therefore built with ``-fno-inline-funcs``, which keeps each
task and function as a function of its own, so the model is 43 MB of C++.
Verilator reports every such function that reads or writes a variable of
its module (warning IMPURE), because it cannot order those accesses against
other processes. The warning is waived for this model alone
(``COVERAGE_SPLIT_FLAGS``), because the tasks are called from the test
process, which waits on clock edges, and no RTL file raises it. Every model
is compiled at ``-O1``, which for the top-level testbench gave the times in
the following table, measured before the unit models moved from ``-O0`` to
``-O1`` as well. The model of ``tb_acq`` alone stays at ``-O0``
(``COVERAGE_UNOPTIMIZED_TOPS``), because the file of its testbench
processes was still compiling at ``-O1`` after half an hour on the loaded
machine, and was stopped.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Model of ``tb_top``
     - Build
     - ``top_register_map``
     - ``top_sample_stats``
   * - ``-O0``
     - 256 s, 0.6 GB
     - 20 s, pass
     - Over 180 s, stopped
   * - ``-O1``
     - 352 s, 0.6 GB
     - 3.5 s, pass
     - 46 s, pass
   * - Simulator
     -
     - 2 s
     - 4 s

The times are processor time, and a build takes 25 s more to generate the
C++. The top-level model is built first and alone, with every job of the
run, and the other models are then built side by side with one job each.
The simulator's times are the wall-clock times of the shortest passing
runs of ``make test`` on this tree. The top-level rows in ``COVERAGE_TOP_ROWS``
are those that take the least time in the simulator.

A row with the ``random-state`` flag starts from zeros under coverage,
because Verilator randomizes the start state of the whole model, testbench
included. Randomized so, ``acq_search_random_state_replica`` ran into its
cycle watchdog, although it passes in the simulator. ``make test`` runs
these rows from a random start of the design alone.

``make coverage`` fails on a unit below 90% of its lines or of its
branches, on a cover point of section 3.2 that exists and is missed, and
when it cannot complete its report: a missing tool, file list or exclusion
file, a model that does not build within 3,600 s, a row that fails or runs
past the runner's limit, a line of coverage data or of the cover point
tables that cannot be parsed, or an exclusion that matches nothing.

The figures are listed in the following table, as measured by
``make coverage`` on this tree with three jobs.

.. list-table::
   :header-rows: 1
   :widths: 16 26 26 14 18

   * - Unit
     - Lines hit
     - Branches hit
     - Excluded
     - Result
   * - ``acq``
     - 2,224 of 2,256 (98.6%)
     - 759 of 770 (98.6%)
     - 0
     - Met
   * - ``cmdq``
     - 440 of 446 (98.7%)
     - 125 of 130 (96.2%)
     - 0
     - Met
   * - ``codemem``
     - 49 of 49 (100.0%)
     - 18 of 18 (100.0%)
     - 0
     - Met
   * - ``common``
     - 155 of 155 (100.0%)
     - 90 of 90 (100.0%)
     - 48
     - Met
   * - ``corr``
     - 969 of 990 (97.9%)
     - 279 of 290 (96.2%)
     - 0
     - Met
   * - ``dfe``
     - 214 of 214 (100.0%)
     - 52 of 54 (96.3%)
     - 0
     - Met
   * - ``dma``
     - 234 of 234 (100.0%)
     - 81 of 82 (98.8%)
     - 0
     - Met
   * - ``ingest``
     - 281 of 281 (100.0%)
     - 96 of 96 (100.0%)
     - 0
     - Met
   * - ``loop``
     - 973 of 1,021 (95.3%)
     - 365 of 380 (96.1%)
     - 0
     - Met
   * - ``mitig``
     - 435 of 441 (98.6%)
     - 135 of 140 (96.4%)
     - 0
     - Met
   * - ``regs``
     - 490 of 491 (99.8%)
     - 165 of 166 (99.4%)
     - 0
     - Met
   * - ``replica``
     - 353 of 358 (98.6%)
     - 134 of 136 (98.5%)
     - 0
     - Met
   * - ``ring``
     - 91 of 91 (100.0%)
     - 48 of 48 (100.0%)
     - 0
     - Met
   * - ``sched``
     - 1,015 of 1,037 (97.9%)
     - 394 of 414 (95.2%)
     - 0
     - Met
   * - ``time``
     - 645 of 670 (96.3%)
     - 180 of 186 (96.8%)
     - 0
     - Met
   * - ``top``
     - 5 of 5 (100.0%)
     - 2 of 2 (100.0%)
     - 0
     - Met

A run of ``make coverage`` on this tree, three jobs at a time, ran 204 rows
on 32 models, and none failed. Every unit was
at or above 90%, with 98.0% of lines and 97.8% of branches overall, and it
hit all 54 cover points of section 3.2. The points of the common unit that
are excluded are the bodies of the RAM wrappers' elaboration-time
functions.

An earlier run of the unit rows alone, on an earlier tree, failed on
``regs_random_state_smallest``. Under Verilator the row draws its own
random sequence from the seed. A write of ``48b3339c`` with strobes ``0111``
to ``0x082b`` was answered OKAY where the testbench expected SLVERR. The address is ``EVENT_STATUS``, a read-only register, so OKAY is
the answer that section 8.1 of the interface specification gives. The
register testbench lacked ``EVENT_STATUS``, ``ACQ_CYCLES``, ``ACQ_FIRST_LO``
and ``ACQ_FIRST_HI`` and took their addresses for holes. It now models all
four, the ``ARMED`` bit of ``TIC_STATUS`` and the ``RESULT`` field of
``ACQ_STATUS``, and drives every status field that they read at random.

3.2 Cover points
----------------

The cover points that coverage closure must hit are listed in the following
table. A point whose state reads exists is a ``cover property`` or
covergroup of a unit checker, or of a cover module in ``dv/cover/`` that
only the coverage models compile. ``make coverage`` reads the name, module
and state of every row and reports each. A point inside a generate loop must
be hit in every iteration (per sub-band or per read port), and a covergroup
in every bin. Covergroups use plain coverpoints and crosses without
``binsof``, because the coverage run ignores it. A point that exists and is
missed fails ``make coverage``. A point whose state reads unmet does not,
and its reason is given in the second table.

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
   * - ``c_min_spacing``
     - Samples leave the crossing at the minimum spacing of six core cycles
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
   * - ``c_abort_search``
     - A search stopped by ABORT or a restart, after at least one frame and
       with frames in flight, ends its stream at a frame boundary and
       clears the path with no frame open
     - ``kg_acq_control_checker``
     - exists
   * - ``c_record_stall``
     - An acquisition record waits on the ring writer
     - ``kg_acq_control_checker``
     - exists
   * - ``c_back_to_back``
     - Two transforms leave in consecutive cycles
     - ``kg_acq_fft_checker``
     - exists
   * - ``c_size_change``
     - A transform of another size starts without retraining
     - ``kg_acq_fft_checker``
     - exists
   * - ``c_bin_boundary``
     - A frame starts while the last bin is still written
     - ``kg_acq_accum_checker``
     - exists
   * - ``c_overrun``
     - The capture check finds its samples overwritten
     - ``kg_acq_capture_checker``
     - exists
   * - ``c_peak_and_scan``
     - One item feeds the peak of a bin and the scan of the bin before
     - ``kg_acq_peak_checker``
     - exists
   * - ``c_word_change``
     - The streamed replica moves to its next code word
     - ``kg_acq_replica_checker``
     - exists
   * - ``c_consecutive_picks``
     - Two engines take channels in consecutive cycles
     - ``kg_sched_cover``
     - exists
   * - ``c_window_edge``
     - A channel is dispatched with its next block at ``B - 6``
     - ``kg_sched_cover``
     - exists
   * - ``c_epoch_end_lane``
     - An epoch ends on lane ``l``, for each lane, as the last sample of
       its dump record gives it
     - ``kg_corr_cover``
     - exists
   * - ``c_slot_overwritten``
     - The end-of-block slot check finds the block overwritten
     - ``kg_corr_cover``
     - exists
   * - ``c_ring_full``
     - A ring writer waits on a full ring
     - ``kg_dma_cover``
     - exists
   * - ``c_writes_outstanding_max``
     - Eight writes outstanding
     - ``kg_dma_cover``
     - exists
   * - ``c_reads_outstanding_max``
     - Eight reads outstanding
     - ``kg_dma_cover``
     - exists
   * - ``c_error_in_flight``
     - An error response while later records of the ring are in flight
     - ``kg_dma_cover``
     - exists
   * - ``c_blank_hold``
     - A sample blanked by the hold count alone
     - ``kg_blanker_cover``
     - exists
   * - ``c_scale_step``
     - The adaptive scale steps up, and steps down
     - ``kg_requant_cover``
     - exists
   * - ``c_halfband_saturate``
     - A half-band output saturates
     - ``kg_halfband_cover``
     - exists
   * - ``c_read_behind_load``
     - A client read waits while a code-memory load write is granted
     - ``kg_codemem_checker``
     - exists
   * - ``cg_epoch_end``
     - Lane of each epoch end, crossed with the RATE flag of the channel's
       next epoch
     - ``kg_corr_cover``
     - exists
   * - ``cg_slew``
     - Slew direction crossed with primary wraps crossed (none, one,
       several) and lengthened epoch, and direction crossed with pilot
       secondary wrap crossed and lengthened epoch. A secondary wrap needs a
       primary wrap, so those two are not crossed. A backward slew crosses
       no primary wrap only at a start.
     - ``tb_corr``
     - exists
   * - ``cg_tic``
     - Lane of the TIC sample, crossed with its word in the block (first,
       inner, last), for a dispatched block that holds the sample
     - ``kg_corr_cover``
     - exists
   * - ``cg_status``
     - Each command status with each opcode that section 5 allows for it
       (46 pairs)
     - ``kg_cmdq_cover``
     - exists
   * - ``cg_stop_reason``
     - Each stop reason in a channel-stop record
     - ``kg_sched_cover``
     - exists
   * - ``cg_reset_phase``
     - Core reset in each AXI4-Lite phase (idle, write request, write
       response, read request, read response) and ADC reset while samples
       stream, each followed by an access in the first cycle
     - ``kg_reset_cover``
     - exists
   * - ``cg_interrupt``
     - Each ``INT_STATUS`` source seen on its output, set while masked, and
       cleared by a W1C
     - ``kg_interrupt_cover``
     - exists
   * - ``cg_axi_response``
     - OKAY, SLVERR and DECERR on ring writes and on loads
     - ``kg_dma_cover``
     - exists
   * - ``cg_clock_stop``
     - Clock stops shorter and longer than ``STOP_TIMEOUT``, and
       ``ENABLE`` cleared during a stop. A stop is a gap in the samples of
       more than half of ``STOP_TIMEOUT``.
     - ``kg_clock_stop_cover``
     - exists
   * - ``cg_record_kind``
     - Every record kind in its ring
     - ``kg_dma_cover``
     - exists
   * - ``cg_acq_job``
     - Each job type, searches and builds at ``N`` of 1,024 and
       ``FFT_MAX_POINTS``, searches at ``K`` of 1 and 15 and of 1 and 63
       bins (63 is the largest ``BINS``), and an aborted capture, search and
       build
     - ``kg_acq_job_cover``
     - exists
   * - ``cg_tic_request``
     - One-shot, periodic and ``TIC_NOW`` TICs, a refused third TIC, and a
       pending channel that stops
     - ``kg_tic_cover``
     - exists

Every cover point of the table was hit in the ``make coverage`` run of
section 3.1.

4 Targets
=========

The targets of the requirements are listed in the following table with the
make target and test row that measure each. A figure is quoted only where
that row has measured it, from the row's log.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Target
     - Measured by
     - State
   * - Prompt correlation within 0.1 dB of a double-precision correlation of
       the same samples
     - ``make test``, row ``top_channel_prompt_accuracy``
     - Measured: 0.0387 dB worst over 16 epochs.
   * - Arctangent within 2^-12 cycle of double-precision atan2
     - ``make test``, row ``loop_cordic_atan``
     - Measured on the design's CORDIC: 1.239e-05 cycle worst over 26,931
       vectors, 0.051 of the limit. The model's own arctangent, measured by
       ``loop_atan_accuracy`` over 214,662 pairs, is 1.250e-05 cycle at
       worst.
   * - With 128 channels on L5/E5a and acquisition running, no ring overrun
       over 5 ms of samples and engine occupancy at most 80%, from the
       engine counters
     - ``make test``, row ``top_acq_occupancy``
     - Measured: 59.3% and 58.7% and no overrun. Without acquisition,
       ``top_occupancy`` measured 58.6% on each engine over 5 ms and no
       overrun, and ``top_loop_occupancy`` 58.7% with every channel
       tracking. With every epoch ending on a block's last sample,
       ``top_occupancy_aligned`` measured 59.4% on each engine, 0.98 engine
       cycles more per epoch end than with mid-block ends.
   * - A 41-bin, 16,384-point search sustains at least 1.8 samples per
       cycle
     - ``make test``, row ``acq_engine_throughput``
     - Measured: 1,376,553 cycles in ``ACQ_CYCLES``, 1.952 samples per
       cycle. ``top_acq_throughput`` measured 1.952 at the top as well.
   * - At 42 dB-Hz (1 ms coherent, four noncoherent), at least 95% of 200
       seeded cases detected with code phase within one sample and Doppler
       within one bin, scored on the bit-exact model. The RTL matches the
       model on ten cases, and misses are printed.
     - ``make test``, rows ``acq_model_detection`` (model) and
       ``top_acq_search_l1``, ``top_acq_search_g1`` and
       ``top_acq_search_l1_fft4096`` (design against model)
     - Measured on the model: 200 of 200 at N = 4,096 and four samples a
       chip. The design matches the model bit-exactly on 12 searches.

5 Not covered yet
=================

The following is not covered by any test today.

* No row measures the epoch split with memory codes shorter than about
  100 chips, whose wraps come closer together than the queue refills.
* No row runs four engines reading memory codes with slews at once, which
  can pass their share of the code-memory port.
* Both waivers of the mutant table are used.
* The tests named as planned in section 2, among them ``ENABLE`` written
  to a ring as it meets a write error.
* ``corr_ref.c`` and the channel model, ``loop_ref.c`` and the loop model,
  and ``notch_ref.c`` and the notch model are pairs of references for the
  same arithmetic, and no test compares them.
* The checkers of the loop engine, the time unit and the notches hold no
  cover property.
* ``make coverage`` runs only the top-level rows that ``COVERAGE_TOP_ROWS``
  names and no unit rows of further parameter sets (section 3.1), so code
  that only other parameter sets elaborate is not counted.
* CI with coverage and the proofs took 28.5 minutes on eight cores
  (section 1.9), close to the half hour it aims at.
* The loop engine proof is bounded at depth 112, which takes two records
  through the engine.
* The corner-case counts printed by ``tb_corr`` and ``tb_sched`` are not
  required to be non-zero.
* The throughput figures that ``tb_corr`` prints read signals inside the
  engine. They are informative and are not a check.
* ``check_model.py`` and ``check_channel.py`` run under ``make model``,
  which is not part of CI.
* The gate-level runs of ``make gates`` (section 1.10) take the synthesized
  netlist, not the routed one, simulate no delay, and run one top-level
  test. They are not part of CI. On the netlist, the second command push
  after reset leaves the AXI4-Lite response signals unknown (a known
  failure), and ``top_resets`` fails for the same reason.
