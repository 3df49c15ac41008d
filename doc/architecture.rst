.. ==========================================================================
.. architecture.rst : block design of the baseband subsystem
.. ==========================================================================

==========================================
Kalgoorlie-GNSS Baseband: Architecture
==========================================

1 Design overview
=================

The subsystem turns two ADC streams into correlator dumps, loop updates,
measurement latches and acquisition results, and writes them to rings in
system memory. It is built from the units in the following table. Each unit
has a folder under ``rtl/`` and its modules carry the prefix ``kg_``.
Units are joined by SystemVerilog interfaces with modports, and ``kg_top``
has flat ports. The ports, registers, commands and record formats are
specified in ``doc/interface.rst``, and this document does not repeat them.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 56

   * - Unit
     - Folder
     - Clock
     - Job
   * - Sample ingest
     - ``ingest``
     - ADC and core
     - ADC capture, receiver count, sample FIFO, restart handshake, code
       histograms, AGC words, clock-loss watchdog
   * - Digital front end
     - ``dfe``
     - core
     - NCO mixers and half-band decimators for the three sub-bands
   * - Interference mitigation
     - ``mitig``
     - core
     - Pulse blanker, two adaptive notches per sub-band on one shared
       datapath, 4-bit requantizer, window statistics
   * - Sample rings
     - ``ring``
     - core
     - One ring per sub-band, copied per engine, block tags and read ports
   * - Command queue
     - ``cmdq``
     - core
     - 256-entry queue with one list per channel, entry checks, status
       records, command stage answers
   * - Context store and scheduler
     - ``sched``
     - core
     - Channel contexts and stages, slew positioner, block pick and
       dispatch, ownership, dump queue, TIC progress toward the time unit
   * - Replica generator
     - ``replica``
     - core
     - LFSR and memory codes, secondary codes, subcarriers, tap replicas
   * - Code memory
     - ``codemem``
     - core
     - 512-Kbit code RAM shared by the replica generators, the acquisition
       replica and DMA loads
   * - Correlator engine
     - ``corr``
     - core
     - Eight lanes, carrier NCO with 64-phase replica, six taps, 32-bit
       accumulators, epoch split, TIC latch
   * - Loop engine
     - ``loop``
     - core
     - CORDIC discriminators, loop filters, C/N0 and lock detection,
       bump-jump monitor, Tong search and bypass, on the dump stream
   * - Acquisition engine
     - ``acq``
     - core
     - Capture mixer and decimator, snapshot RAM, Doppler mixer, forward
       and inverse transforms, spectrum cache, noncoherent accumulation,
       peak search, snapshot transfers
   * - Measurement and time
     - ``time``
     - ADC and core
     - TIC generation, pending channels, measurement ring records, event
       tags, PPS with quantization error
   * - DMA
     - ``dma``
     - core
     - AXI4 manager, ring writers, code-memory and snapshot loads
   * - Registers
     - ``regs``
     - core
     - AXI4-Lite subordinate, register file, command push, interrupts
   * - Top level
     - ``top``
     - both
     - Unit instances and flat ports

2 Clocks and crossings
======================

The ADC clock (``adc_clk``, 81.84 MHz) runs the ADC capture, the 64-bit
receiver count, the ADC half of the restart handshake, the event tagger, the
PPS generator and the AGC outputs. Everything else runs on the core clock
(``core_clk``, 575 MHz, period 1.739 ns), both AXI ports included. Each
domain has its own synchronous active-low reset (``adc_rst_n`` and
``core_rst_n``). A module with one clock names its ports ``clk`` and
``rst_n``.

Signals cross between the domains only through the wrappers in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 22 20 14 44

   * - Crossing
     - Wrapper
     - Direction
     - Contents
   * - Sample FIFO
     - ``kg_async_fifo``
     - ADC to core
     - Three 4-bit codes and the restart marker, 16 entries
   * - Restart request
     - ``kg_sync2``
     - core to ADC
     - Level
   * - Restart acknowledge
     - ``kg_sync2``
     - ADC to core
     - Level
   * - Restart count
     - ``kg_cdc_handshake``
     - ADC to core
     - Receiver count of the first sample after a restart (64 bits)
   * - AGC words
     - ``kg_cdc_handshake``
     - core to ADC
     - Two 8-bit gain words
   * - Event tags
     - ``kg_async_fifo``
     - ADC to core
     - Receiver count and number of each event edge, 8 entries
   * - PPS records
     - ``kg_async_fifo``
     - ADC to core
     - Count, quantization error and number of each edge, 2 entries
   * - PPS commands
     - ``kg_cdc_handshake``
     - core to ADC
     - Settings (enable, period, fraction, width), arm, disarm and step
   * - Dropped counts
     - ``kg_cdc_handshake``
     - ADC to core
     - Dropped event and PPS records, both 16-bit counts
   * - Settings and counts wanted
     - ``kg_sync2``
     - both
     - Level raised by a side that lost its copy in its own reset

The core clock is 7.03 times the ADC clock. The core side empties the sample
FIFO much faster than it fills, and the FIFO depth covers only the
synchronizer latency. It cannot fill while ingest is open.

3 Sample path
=============

3.1 Ingest
----------

The ADC side registers the three codes on each ADC clock edge and counts
them with the receiver count. While ingest is open, each sample enters the
sample FIFO, and the first sample after a restart carries the restart marker.
The core side receives the count of that sample through the restart-count
word and counts the later samples itself. Each core-side sample thus carries
its full receiver count without a 64-bit crossing per sample. The handshake
that opens ingest is described with the resets in section 9.

The code histograms and the AGC loop run on the core side, on the samples
leaving the FIFO. The gain words cross to the ADC domain when they change.

3.2 Front end
-------------

The front end runs at the ADC sample rate in the core domain. With about
seven core cycles per input sample, each mixer and each half-band stage
shares one multiplier bank over those cycles. Sub-band sample ``n`` of band
``b`` belongs to receiver count ``n * D_b``, where ``D_b`` is 4 for L1/E1
(20.46 Msps), 8 for G1 (10.23 Msps) and 2 for L5/E5a (40.92 Msps). The
decimators take their output phase from the receiver count, and a sample
index does not depend on reset history.

3.3 Mitigation
--------------

Each sub-band has its own chain (``kg_mitig_band``) of pulse blanker,
adaptive notches and requantizer, in that order. The blanker zeroes a
sample whose magnitude estimate exceeds a threshold, and the samples of the
hold count after it. The requantizer maps each component to a 4-bit signed
value with a fixed or adaptive scale. Power before and after mitigation,
blanking counts, the scale and the notch frequencies are latched once per
window of 1,024 samples for firmware.

The two notches of a sub-band work side by side on the blanker output, not
one after the other. Each notch holds a phase, a frequency and a complex
tone amplitude, and subtracts its tone estimate from the sample. Both adapt
on one shared error signal, the output ``y = x - r_0 - r_1``. The amplitude
moves toward the tone left in ``y``, and the frequency moves by a
sign-gradient step of ``2^SHIFT`` toward the strongest narrowband component
near it. The two notches start a quarter of the sample rate above and below
the band centre, because two notches that see the same error and start alike
would move together.

Both notches of a sub-band share one datapath (``kg_mitig_notch``). A sample
is worked in twelve steps, counted from the cycle it is accepted, as in the
following table. Notch 1 follows notch 0 one step behind through the shared
multipliers, and every multiply takes registered operands and two pipeline
stages.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Steps
     - Work
   * - 0
     - Output ``y`` formed from the tone estimates prepared for this sample
   * - 1 and 2
     - Phase advance by the frequency, carry-split in two halves
   * - 1 to 5
     - Error and gradient products, notch 0 then notch 1
   * - 3 to 5
     - Table read and quadrant fold of the new phase
   * - 5
     - Output leaves for the requantizer
   * - 5 to 7
     - Amplitude and frequency updates, carry-split
   * - 7 to 11
     - Tone estimates for the next sample, notch 0 then notch 1

Sub-band samples arrive at least 12 core cycles apart, because the ADC period
is at least six core cycles and the fastest sub-band (L5/E5a) is decimated by
two. The steps of two samples therefore never overlap, and the notch holds
one sample rather than a pipeline of them. The output waits until step 5 so
that the frequencies of a window are settled before its last sample reaches
the window statistics. The sine and cosine come from a quarter-wave table of
256 entries, a constant package written by ``kg_mitig_notch_table_gen.py``.
With both notches disabled the chain passes the blanker output unchanged.

3.4 Sample rings
----------------

Each sub-band ring holds 8,192 samples as 1,024 words of eight samples (64
bits). A block is 128 words and starts at a sample index that is a multiple
of 1,024. The ring publishes the index ``B_b`` of the newest complete block
of each sub-band on ``kg_if_ring_status``. Block ``B_b + 1`` arrives into
slot ``(B_b + 1) mod 8``, which held block ``B_b - 7``, so the intact blocks
are ``B_b - 6`` to ``B_b``.

Each slot carries the index of the block it holds, and the tag changes with
the first word of a new block. An engine checks every word it reads against
the block the writer has reached, and files a failed check before the word
is correlated, so a dump never holds an overwritten sample. The job then
ends with OVERRUN, and only a dump of an epoch that ended before that word
is kept.

Each engine has a private copy of the three rings (3,072 words) in one
single-port RAM. The writer broadcasts each completed word to all copies in
the same cycle. A write takes the RAM for one cycle and holds the reader of
that copy (``req_ready`` low on ``kg_if_ring_read``) for that cycle. The
acquisition capture shares the copy of engine 0, at a priority above the
engine. It starts with the next block to complete and reads at most one
word for each word written to its sub-band. Its share of the port is thus
bounded by the sub-band rate.

4 Channel processing
====================

The channel path is split into three units. The command queue (``cmdq``)
takes pushes, checks them and answers the scheduler's stage requests. The
scheduler (``sched``) holds the contexts, picks and dispatches blocks and
merges the records toward the loop engine. The engines (``corr``, each with
a ``replica`` generator) correlate. The modules are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Modules
     - Job
   * - ``kg_cmdq``, ``kg_cmdq_links``
     - Queue RAM, one linked list per channel and the free list
   * - ``kg_cmdq_sequencer``
     - Operation sequencer of the queue
   * - ``kg_cmdq_push``, ``kg_cmdq_starts``, ``kg_cmdq_status``,
       ``kg_cmdq_flags``
     - Full test and entry checks, STARTs queued and presented, status
       records, per-channel flags
   * - ``kg_cmdq_record_fifo``
     - Status records waiting for the dump ring
   * - ``kg_sched_contexts``
     - Grouping of the context store, start sequencer and channel window
   * - ``kg_sched_context``, ``kg_sched_context_ram``
     - The six context RAMs, each with a read address register per group of
       macros
   * - ``kg_sched_front``
     - Grouping of the pick and the ring views for stage C
   * - ``kg_sched_pick``, ``kg_sched_flags``, ``kg_sched_bands``
     - Ready vector, two-class pick, per-channel flags, ring state by
       sub-band
   * - ``kg_sched_dispatch``, ``kg_sched_merge``
     - Block check, stage merge and dispatch registers
   * - ``kg_sched_writeback``, ``kg_sched_requests``
     - Write-back arbitration, and the FIFO of the stage requests that
       follow it
   * - ``kg_sched_control``, ``kg_sched_positioner``
     - Start, stop and slew sequencing, LFSR positioning
   * - ``kg_sched_resume``
     - Resume point of a channel whose block a restart cut
   * - ``kg_sched_window``
     - Channel window access to the context store
   * - ``kg_sched_records``, ``kg_sched_dump_queue``
     - Ordered dump queue, its sideband and the loop engine's copy of the
       configuration
   * - ``kg_sched_record_path``, ``kg_sched_tic``
     - Grouping of the engine records, and the TIC latch records and
       channel progress toward the time unit
   * - ``kg_sched_status``, ``kg_sched_occupancy``
     - Counters, status word and engine busy counts
   * - ``kg_corr_jobs``, ``kg_corr_prep``
     - Two job slots, the next prepared while the current one runs
   * - ``kg_corr_seq``, ``kg_corr_read``
     - Pass sequencer with the epoch split, block word reads and slot check
   * - ``kg_corr_nco``, ``kg_corr_trig``, ``kg_corr_mac``
     - Code and carrier phases per lane, 64-phase sine and cosine,
       wipe-off, tap products and accumulators
   * - ``kg_corr_output``
     - Dump and TIC latch records, and the write-back
   * - ``kg_replica``, ``kg_replica_source``, ``kg_replica_window``
     - Code sources, running and slewed chip windows, tap replicas

4.1 Blocks and ownership
------------------------

A channel is tied to one sub-band and moves through that sub-band's blocks
in order. Its context holds its next sample, whose block is its next block
and from which lanes are enabled. That sample is the first of the block,
except for the start sample and the last sample of a START block that its
job held back (section 4.3), which the next job on the same block
correlates. The
scheduler marks a
channel ready when it is active, its next block is complete, its staged
update is ready (including any slew position), no loop update is pending for
it and it is not held.

The ready set is a register vector of one bit per channel. The pick is
round-robin in two classes, and channels at least four blocks behind go
first. It is pipelined over two cycles, and a channel is marked held in the
cycle it is picked, so a pick still in the pipeline is masked from the next
one. The context of the picked channel is read in stage C and registered in
stage D, stage E tests its next block against the ring, and stage F applies
the decision to the flags and the dispatch registers. The scheduler registers
the ring's progress, so it sees each block completion a cycle after the ring
reports it. A held channel stays held until the engine's write-back of its context
has been committed and the dumps of its block have entered the ordered dump
queue. The scheduler does not read the state of a held channel, and a
channel's dumps cannot overtake each other when it moves between engines.

A channel whose next block is older than ``B_b - 6`` at dispatch has lost
samples. It is stopped with the reason OVERRUN, and the same happens when the
engine's end-of-block tag check fails. The write-back of a job that fails the
check holds the first sample after its last dump with a sample count of zero,
or its own starting position and count when no epoch ended in it. The stop
sequencer subtracts the sample count from a position inside a block, down to
the block start, to name the first sample of the epoch in progress.

A restart clears the engines and drops the write-back of every block in
progress, although dumps of epochs that ended earlier in those blocks may
already be in the dump queue. The scheduler therefore keeps, per channel, a
flag and the offset after the last sample of its newest dump handed on
(``kg_sched_resume``), until the write-back commits or the channel stops, and
the stop sequencer builds the TIMEBASE record from the epoch after that dump
and its first sample. An offset of 1,024 names the first sample of the next
block. At a restart, a channel whose START is queued or being
positioned is marked, and it is halted with TIMEBASE as soon as its START
makes it active.

4.2 Context store
-----------------

The context is split by writer, because the RAMs have no write mask. The
following table lists the six context RAMs.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - RAM
     - Contents
     - Writers
   * - Engine state
     - Code and carrier phases and rates, whole-cycle carrier count, LFSR
       states, epoch number and position, accumulators, sample counts, next
       block
     - Engine write-back, and channel start while the channel is idle
   * - Configuration
     - Sub-band, code sources, modulation, secondary codes, epoch length,
       tap offsets, loop mode, dump enable, aiding ratio, start state
     - Firmware window while idle, and fields of applied commands
   * - Command stage
     - Fields for the next epoch boundary, each with a valid bit, and the
       epoch they name
     - Command queue only
   * - Loop stage
     - Rates, slew, mode and bandwidth entry for a named epoch, each with a
       valid bit
     - Loop engine only
   * - Command slew position
     - LFSR states and chip position after a staged command slew
     - Positioner, for the command stage
   * - Loop slew position
     - LFSR states and chip position after a staged loop slew
     - Positioner, for the loop stage

The two stages are merged when the block is dispatched, with a fixed
precedence. Command fields override loop fields, and loop fields apply only
when the mode of the epoch, after its commands, is tracking or Tong search.
Each engine prefetches the context of its next dispatch while it works on
the current block, so the RAM latency is hidden. A context RAM is built of
groups of 64-bit macro columns, four to a group at 128 channels, and each
group has its own copy of the read address register, which keeps the
address fan-out to each group small.

4.3 Correlator engine
---------------------

An engine processes one word (eight lanes) per cycle. The lane carrier
phases are the group base phase plus ``k * rate`` for ``k = 0..7``. The
multiples are prepared at dispatch, and the 32-bit adders are split into
carry-pipelined halves. The top six bits of each lane phase select a 64-phase
sine and cosine. Each sample is wiped off once and multiplied by the six
replica values. Per tap, an adder tree sums the eight lanes into 32-bit I and
Q accumulators. Each multiply takes two pipeline stages. A 4-lane build
takes two cycles per word.

The carrier phase is 64 bits wide. A signed 32-bit whole-cycle count sits
above the 32-bit fraction and advances with the carry of the NCO. The
phase of any sample is then the start phase plus the sum of the applied
rates, in exact integer arithmetic. The code phase has its whole chips in
the epoch number, period and chip index.

An epoch ends at the sample where the code phase crosses the epoch boundary,
which can be on any lane. That group is issued twice. The first pass enables
the lanes before the boundary under the old epoch's state. The second pass
dumps and clears the accumulators, restarts the period count and enables the
remaining lanes under the new epoch's state, with the staged update applied.
The carrier phase of the boundary lane, whole cycles included, is the
starting point of the second pass, so no carry is lost at the split. The
split costs one cycle, and none when the boundary falls on the first lane of
a group (measured by ``make test``, rows ``corr_split_l8`` and
``corr_split_l4``).

The boundary takes a pass of its own, without lanes, in three cases: before a
stop, at a TIC on the boundary sample (the latch then sees the new epoch),
and at the end of the block when the epoch ends on its last sample.

An epoch that ends on the last sample of a block is dumped by that block's
job, which applies the staged update of the next epoch there, so the position
saved names the next epoch with no sample of it. The scheduler does not
report that stage applied at the write-back, because the stage after it
must stay open to pushes until the channel's next block is complete. When
the pick finds such a channel's next block complete and intact, the
scheduler sends the deferred report to the command queue instead of a
dispatch, and the channel waits for the answer, which holds the stage of
the epoch after. The next dispatch then carries that stage and the loop
update of the same epoch, so the next job can close its epoch on the block's
last sample as well, and every block of the channel is read by one job.
The pick treats such a channel like any ready one, and the answer clears its
outstanding flag as for any stage request. The report enters the stage
request queue ahead of the sequencer and the write-back, but never takes its
last free entry, which is left to the write-back. A report that finds no
room is dropped like a cancel and sent at the channel's next pick. A stage that stops the channel is
not deferred: the job ends with the stop, and the stop sequence reports the
stage with it.

A START job carries the stage of the start epoch and cannot also carry the
next one. When the start epoch ends on the last sample of the START block,
the job stops before that sample, and the next job on the same block
correlates it and closes the epoch. The scheduler adds one to the lag of
such a channel at the write-back, because its next block is the one it has
just read. This costs one job on the START block only.

A slew is applied by the second pass like the other fields of the
update. Its lanes read the slewed replica window (section 4.4), and the
1/256-chip part of the slew is added to the pass step and to each lane
offset, so no pass of its own moves the code. With that fraction, a pass
over a whole group of eight lanes at the largest code rate can move the code
five chips, one more than the window shifts in a cycle. When the boundary
falls on the first lane of a group, the slewed pass therefore stops before
the last lane, which takes a pass of its own. An epoch end with a slew costs
one cycle wherever it falls (``make test``, rows ``corr_split_slew_l8``,
``corr_split_slew_fast_l8`` and ``corr_split_slew_l4``).

The largest code rate is 0.5 chip per sample on L1/E1 and L5/E5a and 0.25
chip per sample on G1. The minimum epoch is 512 chips on L1/E1 and L5/E5a and
256 chips on G1, and it also applies to epochs that follow a slew (section
4.6). An epoch thus spans at least 1,024 sub-band samples, and at
most one epoch ends in a block. A 1 ms G1 epoch of 511 chips is legal.

A dump carries the channel, epoch number, sample count, last sample index,
the twelve accumulators and status flags. Its sample count is the number of
samples correlated in the epoch.

4.4 Replica generator
---------------------

Each engine has one replica generator, and the acquisition engine has a
simpler one of its own for spectrum builds (section 6.3).
Each component (pilot and data) takes its primary code from a pair of
programmable LFSRs (up to 14 stages and 16,383 chips) or from the code
memory. A secondary code of up to 128 chips per component is one code-memory
word, read at dispatch and indexed at each primary wrap.

The generator keeps a window of chips around the prompt position that covers
one group's advance (at most four chips) and the spread of the tap offsets.
Each tap's replica at each lane is the window chip at the prompt phase plus
the tap offset, combined with the subcarrier taken from the chip fraction.
That is none for BPSK, a square wave for BOC(1,1), and the weighted BOC(1,1)
and BOC(6,1) sum for CBOC(6,1,1/11). Tap offsets are signed, in 1/256 chip,
which is finer than one sample at all sub-band rates. The window is filled
from the code memory during the context prefetch, and a new dispatch starts
without waiting for code words.

Each job slot has a second window for a job that applies a slew, at its
start sample or at an epoch end inside the block. It is loaded with the
first window and starts at the slewed tail, the chip 16 before the slewed
prompt. The LFSR states come from the slew positioner. The secondary
indices are worked out by the job preparation from the context's indices,
the primary wraps up to the slew and the slew's move, reduced modulo each
secondary length. The job is ready when both windows are full and every
memory-code source has 88 of its 96 chips queued. The replica serves the
code-memory requests of the slot that ran the last pass ahead of the fill
of the other slot, so the job in progress keeps its queue filled across a
primary code wrap. The slewed pass switches the
slot to the second window, and the write-back takes its tail state from the
window in use.

4.5 Commands
------------

The command queue holds 256 entries in one RAM, linked into one list per
channel, with a free list. A push into a full queue is refused with SLVERR
and counted, before any other check. A command that fails a check on entry
is rejected with a status record. Status records wait for the dump ring in a
FIFO of 256 records, and a record counts in the queue level until it leaves
that FIFO, so a held dump ring fills the queue and further pushes are
refused instead of stalling the register bus. The sequencer never waits for
the FIFO, and a stage answer is held apart until the records emitted before
it are taken.

Before a channel is dispatched, the command queue moves each queued command
that names the channel's next epoch into its command stage. The engine
applies the stage at the split group, all fields together. A command whose
epoch has already begun, or whose block was dispatched before the command
reached the stage, ends as late. Each command ends in one status record. A
command that names an epoch at least two epochs ahead of the channel's
current epoch when it is pushed is never late.

When a channel stops for any reason, the command queue retires each of its
queued commands with the status STOPPED and frees the entries. The entry
checks take the channel as idle once the scheduler has queued its stop
record, although the retirement can wait behind a held dump ring. A START
accepted in that time is linked behind the old commands, the retirement ends
at it, and it is presented to the scheduler only after the retirement. The
old commands' STOPPED records therefore precede the new START's status
record and the dumps of its activation. The epoch-order check restarts with
each START. A START names the start sample, and the phases and rates at that
sample come from the configuration. Handover from acquisition is a START that
firmware computes from an acquisition record.

4.6 Code slews
--------------

A slew is applied at an epoch boundary, where the chip index is zero. For an
epoch of ``M`` primary periods of ``L`` chips and a slew of ``s`` whole chips,
with ``s = q * L + r`` and ``0 <= r < L``, the chip index becomes ``r`` and
each secondary index moves by the number of primary wraps crossed (``q`` at a
boundary) modulo its length. The epoch that starts there has
``M * L - (s mod (M * L))`` chips left. If that is below the sub-band's
minimum epoch length, the epoch is lengthened by ``M * L``. Epoch boundaries
stay on the data-bit grid after forward and backward slews, and no slewed
epoch is shorter than 1,024 samples. The handling of the 1/256-chip part of a
slew is given in the interface specification.

Because the chip index is zero at the boundary, the LFSR state after a slew
depends only on ``r``. When a slew is staged, a positioner in the scheduler
steps a copy of the initial LFSR states sixteen chips per cycle (at most
1,024 cycles), and the channel is not ready until the position is done. The
engine fills its slewed window from the result while the job is prepared. A
memory code needs no positioning.

4.7 Dump queue and sideband
---------------------------

The dump queue (``kg_sched_dump_queue``) merges the records of the engines,
the status records of the command queue and the channel-stop records of the
start and stop sequencer into one ordered stream toward the loop engine. It
takes one record a cycle by round robin and holds two. A record enters the
queue in the cycle its source handshake completes, so the queue order is the
handshake order, and a channel's dumps keep their order because a channel is
released only after its dumps have entered.

Each record carries the sideband in the following table on
``kg_if_dump``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Meaning
   * - ``mode``
     - Loop mode in force at the dump's epoch. It is the channel's mode when
       the dump enters the queue, because the write-back of its block, which
       can change the mode, follows the dump. Other records carry open.
   * - ``ring``
     - The record goes on to the dump ring. An engine marks each dump of a
       channel with ``DUMP_ENABLE`` clear in a reserved flag bit, and the
       scheduler turns the mark into a clear ring bit and clears the flag
       bit, so the loop engine still sees every dump.

TIC latch records leave the engine queues in ``kg_sched_tic`` before the
dump queue and never reach the dump ring (section 7.2).

4.8 TIC interface
-----------------

The scheduler and the time unit exchange the TIC state over ``kg_if_tic``,
whose signals are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Signals
     - Source
     - Meaning
   * - ``slot_valid``, ``slot_count``, ``pending``
     - time unit
     - The two TIC slots: set, count ``T`` and the vector of pending
       channels of each
   * - ``active``
     - scheduler
     - Channels whose START is accepted and that are not idle again
   * - ``ahead``
     - scheduler
     - Active channels, not held or halting, whose next block is not
       complete yet
   * - ``band``
     - scheduler
     - Sub-band of each channel's newest START, including one refused by
       the configuration checks, whose stop writes it
   * - ``resolve_valid``, ``resolve_channel``, ``resolve_latched``,
       ``resolve_next``
     - scheduler
     - One committed write-back, whether its block latched a TIC, and the
       channel's next uncorrelated sample
   * - ``stop_valid``, ``stop_channel``, ``stop_next``
     - scheduler
     - A channel stopped, for any reason, and its next uncorrelated sample

At dispatch the scheduler reads the channel's pending bits of both slots and
hands them to the engine with the block. The engine latches on the lane that
holds the TIC sample. Because two TICs are at least 8,192 counts apart, no
block holds two TIC samples, and one latch per dispatch is enough. A
write-back is reported in the cycle after it is committed, which is no later
than the cycle in which its channel can first show ``ahead``. An overrun
write-back without a latch is left to the stop that follows it. A halting
channel never shows ``ahead``, because it can stop inside the block it was
last dispatched, and only its stop gives the sample at which it ended.

5 Loop engine
=============

5.1 Place on the record stream
------------------------------

The loop engine (``kg_loop``) sits between the scheduler's dump queue and
the dump ring writer. Every record of the stream passes through it in order:
dumps, command status records and channel-stop records. It processes the
dumps, keeps each channel's loop state from the records, writes updates into
the loop stage of the scheduler, and passes every record on in the order it
arrived. A dump leaves with its PHASE_LOCK flag set from the phase-lock
detector. A record whose ring bit is clear (section 4.7) leaves without a
transfer, after it has been processed like any other.

The state of a channel is one row of the loop state RAM. It is set up by the
APPLIED status record of the channel's START, from the loop engine's own
copy of the channel's configuration words, which the scheduler writes into
the loop configuration RAM with every channel-window write. The APPLIED
records of CARRIER_RATE, CODE_RATE, TAP_OFFSETS and BANDWIDTH change the
state, and a channel-stop record clears the channel's lock flags. Other
records leave the state as it is. Status records sit in the stream between
the dumps of the epochs before and after the one they name, so a command
that names epoch ``x`` changes the state after the dump of ``x - 1`` is
processed and before the dump of ``x``. The ``CH_STATE`` fields of the loop
(C/N0, both locks, bandwidth entry) are flops, one set per channel.

The mode of a dump comes with it on the sideband, so the loop engine keeps
no copy of the channel's mode. It keeps the mode of the channel's previous
dump, and a dump whose mode differs, or the first dump after a START,
enters its mode. Every dump runs the discriminators, the C/N0 estimator and
the lock detectors. A dump in tracking mode also runs the loop filters and
the bump-jump monitor, and a dump in Tong mode runs the Tong counter.

5.2 Pipeline
------------

A record passes the stages in the following table. The CORDIC and the close
unit can hold parts of two records, but records enter at least 32 cycles
apart, so no two records ever meet at the input of a stage.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Stage
     - Module
     - Work
   * - Intake
     - ``kg_loop``
     - Record into one of four slots. The channel's state, configuration
       and status are read two cycles before the discriminator results are
       due.
   * - Discriminators
     - ``kg_loop_discriminator``, ``kg_loop_cordic``
     - Five vectorings (P, VE, E, L and VL) issued on consecutive cycles
       into one CORDIC, then the early-minus-late division in linear mode
       once E + L and E - L are formed, over two cycles. The phase and the
       magnitudes come 50 cycles after intake and the quotient one cycle
       later.
   * - Filters
     - ``kg_loop_filter``, ``kg_loop_multiply``
     - Carrier and code loops in 28 cycles on one shared two-stage
       multiplier. Sums are formed in 50 bits, kept in chunks of at most 17
       bits whose carries are taken when the sum is settled, and saturated
       to 48 bits in the step after
   * - C/N0 and locks
     - ``kg_loop_cn0``
     - Window sums of the prompt magnitude and the phase-lock metric
   * - Modes
     - ``kg_loop_mode``
     - Tong counter, bump-jump counters and the hold-off epoch
   * - Write-back
     - ``kg_loop_writeback``
     - New state row, status, and the stage update for epoch ``e + 2``
   * - Window close
     - ``kg_loop_close``
     - At the 32nd dump of a window: ``2 S2^2 - 32 S4``, square root two
       bits a step, logarithms, estimate in dB-Hz and bandwidth switch, in
       about 50 more cycles

The CORDIC is one pipeline of 22 stages. The first stages turn a vector in
the left half-plane by half a cycle and bring the larger component to
[2^31, 2^32), 16 stages iterate, and the last ones round the phase and the
magnitude. The same stages run the linear-mode division. The angle table is
the constant table of section 6.3 of the specification. Each iteration forms
both the sum and the difference of x and y and lets the direction pick one,
so the direction's fan-out does not lie ahead of the carry chains.

The carrier loop is a third-order PLL aided by a second-order FLL, and the
code loop is a DLL of first or second order aided by the carrier rate times
the channel's code-to-carrier ratio. The coefficients come from the entry of
the bandwidth table that the channel uses, and the C/N0 window switches the
entry. The bump-jump monitor counts epochs in which the very-early or
very-late magnitude exceeds the prompt magnitude, and at its limit it stages
a slew of that tap's offset. Tong-search mode replaces the loops by a Tong
counter on prompt power. On detection it stages the switch to tracking, and
on dismissal a slew of the programmed step. A slew staged from the dump of
``e`` applies at ``e + 2`` while ``e + 1`` is already running. The loop
state therefore keeps the epoch ``e + 2`` as a hold-off, and the Tong
counter and the bump-jump monitor ignore the dumps of earlier epochs.
Bypass mode leaves the rates to firmware commands, for external vector
tracking.

5.3 Rate and interlock
----------------------

The intake takes at most one record every 32 cycles, of any kind and for
all channels together. No two records then compete for the CORDIC, the
filter multiplier or the close unit, and none of them needs arbitration. Four
slots hold a record from its intake until both the record and its stage
write have left, and they leave in intake order.

A record is not taken while an earlier record of the same channel is still
in the engine, from its intake until its state is written back, or until
its C/N0 window close is done. The waiting record stays at the head of the
stream, so the interlock also holds back records of other channels behind
it. The interlock lets every record read the state that the record before
it wrote, without a bypass. The lock of the channel at the head is looked
up a cycle ahead, so a record whose channel was not at the port in the
cycle before waits one cycle while any channel is locked. A record leaves
for the ring a cycle after its slot reaches the head, from a register.

The per-channel status flops and the intake's window counts clear from
registered copies of the reset, one cycle after the other flops, so that
no single flop drives their 2,432 clear pins (at 128 channels).

5.4 Loop updates in the scheduler
---------------------------------

When a dump of a channel in tracking or Tong mode enters the dump queue, the
scheduler sets the channel's loop-pending bit. Every such dump ends in
exactly one loop stage write, which is empty when the dump gives no update,
and that write clears the bit. A channel with its loop-pending bit set is
neither picked for dispatch nor stopped. Its next block therefore always
sees the update of its newest dump, and no stop overtakes a stage write. The
scheduler takes a loop stage write in every cycle out of reset.

A loop-written bit, cleared by the START, marks that the loop stage holds a
write of the channel's present run. At dispatch the loop fields apply only
when that bit is set, the stage names the epoch that is starting, and the
mode of that epoch after its commands is tracking or Tong. A loop slew is
positioned by the slew positioner into the loop slew RAM, and the channel is
not ready until that is done.

The loop update for the boundary after a CARRIER_RATE or CODE_RATE command
was worked out before the loop saw the command. The write-back that applies
a command rate therefore keeps two bits per channel, one for each rate type,
and the merge at the channel's next boundary drops the loop rate of a marked
type. Every write-back that begins an epoch sets the bits anew.

6 Acquisition engine
====================

6.1 Jobs
--------

The acquisition engine (``kg_acq``) runs one job at a time, started by
firmware. The settings are registered at the start and checked in the next
cycle, and a job that fails a check ends at once with its final record. The
jobs are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 36 46

   * - Job
     - Reads
     - Writes
   * - Capture
     - A sub-band ring through the acquisition read port, or the raw ADC
       codes from ingest
     - Snapshot words, direct or decimated, then a job record
   * - Search
     - Snapshot, Doppler list, one spectrum cache slot
     - Bin records if enabled, then a summary record
   * - Spectrum build
     - ``ACQ_CODE``, and the code memory for a memory code
     - One spectrum cache slot, then a job record
   * - Snapshot to memory
     - Snapshot
     - 256-byte records on the snapshot ring, then a job record
   * - Snapshot from memory
     - Memory, through the DMA load engine with the job's own settings
     - Snapshot words, then a job record

A snapshot-from-memory job waits for a firmware load that is running, and
a firmware start in the cycle the job starts its own load is lost, as a
start while the load engine is busy. An abort or a timebase restart stops
the stream at the end of the frame in progress. The frames already in the
search path run out, and the path is cleared once both transforms are idle
and no replica frame is left.

6.2 Capture and snapshot
------------------------

The snapshot RAM holds ``4 FFT_MAX_POINTS`` samples of 8 bits as words of
eight samples in one single-port RAM (8,192 x 64 in the default build). The
running job owns one access in every four cycles, for a capture write, a
search read or a snapshot-to-memory read. Loads from memory, direct or by a
job, use the other three, and write each 16-sample beat as two halves.

A ring capture reads whole blocks in order through the acquisition read
port of engine 0's ring copy, each after it has completed, at most one word
every eight cycles. It checks the slot tag after the last word of each block
as the engines do, and a failed check ends the capture with the status
OVERRUN. A raw capture takes every sample that ingest delivers after the
start.

Decimation is done at capture time. A decimating capture runs every input
sample through the capture mixer and the fractional integrate-and-dump
decimator (``kg_acq_decim``) as it arrives, and requantizes each output to
4-bit I and Q. The snapshot thus holds the decimated samples, and a search
reads them as they are. The mixer NCO is carry-split, and its products take
two stages. Captured samples are packed into words of eight, which come at
least eight cycles apart against a job slot every four, so one holding
register is enough.

6.3 Search path
---------------

A search streams frames of ``N`` samples at two samples a cycle, with no gap
between frames, through the units in the following table. Frames travel on
``kg_if_acq_frame``, which has no ready signal, and carry their exponent,
training mark, saturation flag and a tag with the bin and the first and last
block of the bin.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Unit
     - Work
   * - ``kg_acq_control_stream``
     - Reads one snapshot word every four cycles and sends the training
       frame, then ``K`` blocks for each bin of the Doppler list
   * - ``kg_acq_doppler``
     - Doppler mixer with the bin's frequency word, carry-split phase,
       two-stage products
   * - ``kg_acq_fft_forward``
     - Forward transform, natural in, bit-reversed out (section 6.4)
   * - ``kg_acq_spectrum``
     - Product with the conjugate of the cached spectrum, one cache word of
       four points every two cycles
   * - ``kg_acq_fft_inverse``
     - Inverse transform, bit-reversed in, natural out
   * - ``kg_acq_power``
     - Squared magnitude of both points, exponent doubled
   * - ``kg_acq_accum``
     - Noncoherent accumulation with exponent alignment (section 6.6)
   * - ``kg_acq_peak``
     - Peak, second peak, noise floor and best bin
   * - ``kg_acq_records``
     - Bin, summary and job records toward the acquisition ring

A spectrum build feeds the forward transform from the acquisition replica
(``kg_acq_replica``) instead. It makes the pilot code of ``ACQ_CODE`` at
``M L / N`` chips per sample, two samples a cycle, from LFSRs or from
code-memory words fetched ahead into a buffer. The transform output goes to
``kg_acq_spectrum_build``, which finds the slot exponent from the first
frame and stores the second.

The engine's own logic between these units (the group resets and clears,
the port gating, the slot-check count, the path modes and the selection of
the forward transform's input) is in ``kg_acq_glue``, so that ``kg_acq``
holds only instances and wiring besides its two clear trees. In the same
way the top's choice between a firmware load and a snapshot-from-memory
load is in ``kg_load_select``.

6.4 Transforms
--------------

The forward and inverse transforms are separate pipelines, so a frame can
enter each of them in the cycle after the one before it. Each takes two
points a cycle and carries them in two lanes. The forward input pairs the
even and odd samples, ``x(2t)`` in lane 0 and ``x(2t + 1)`` in lane 1, so
each lane holds an ``N / 2``-point sequence.

Each lane is a radix-2^2 pipeline of single-path delay-feedback stages. A
radix-2 stage ``d`` keeps a delay line of ``2^d`` positions and takes a
butterfly on positions ``p`` and ``p + 2^d``. The two lanes share each delay
line as one 64-bit word. Stages are grouped in pairs (``2g + 1`` and
``2g``) with the rotation by ``-j`` between them, a scaling stage in front of
each pair and a twiddle multiplier after each pair from ``g = 1`` up. A
combining stage then scales both lanes, turns lane 1 by its twiddle and
takes the butterfly across the lanes. It gives ``X(k)`` and ``X(k + N / 2)``
with ``k = r'(p)`` in the same cycle, so the forward output is bit-reversed
in pairs. The spectrum cache stores the points in that order, and the
inverse transform takes them so. It mirrors the forward transform, with the
combining stage first and the pairs from the shortest delay up, and its
output pairs ``y(2t)`` and ``y(2t + 1)`` are the two accumulator cells of
cycle ``t``.

A transform of fewer than ``FFT_MAX_POINTS`` points bypasses its longest
stages. A frame of a new size enters only an idle transform, and is a
training frame. Delay lines of 128 positions and more are one-read
one-write RAMs, shorter ones flops. A delay line of more than 1,024
positions is split into groups of 1,024 (eight register-file macros), each
with its own copy of the pointers and of the input register, so that no
flop drives the pins of more than eight macros. The read pointer is a
counter of its own, three positions ahead of the write pointer. The twiddle
table is an octant table of 2,049 entries, a constant package written by
``kg_acq_fft_twiddle_gen.py``, read in quarters from copies of the entry
register. The mirrored coefficient is registered once and then copied, one
copy per byte multiplier. Each twiddle is a complex multiply of four
stages: byte products, their sums by operand byte, and the full product,
carry-split over the last two. Every butterfly registers its input, and
the delay enable of a stage is a register set a cycle ahead from the entry
count and the tag, with one copy per group of the delay line. A frame
leaves a transform at most ``N / 2 + 160`` cycles after it enters
(``N / 2 + 128`` at 16,384 points, measured by ``make test``,
``acq_fft_max16384_noise``).

6.5 Block floating point
------------------------

Each transform has ``K + 1`` scaling stages, with ``K = floor(log2 N / 2)``.
Each stage shifts every point of a frame right by 0, 1 or 2 with rounding
to even. The shift is chosen from the level that the frame before reached
at the same stage, aiming at 13 bits after the shift, which leaves room for
the growth of the two radix-2 stages that follow. A training frame takes the
largest shift at every stage, and its result is discarded. The frame's
exponent travels with it and grows by each shift. A value that still
overflows is limited and marks the frame saturated. The product with the
cached spectrum adds the slot exponent and 8, and the power doubles the
exponent.

6.6 Accumulation and peaks
--------------------------

The accumulator holds ``N`` cells of 32 bits in two single-port banks of
``FFT_MAX_POINTS / 4`` words of 64 bits, a word holding the two cells of one
cycle. Pair ``t`` sits in bank ``t[0]`` at word ``t >> 1``. The write of a
pair trails its read by seven frame cycles, an odd distance, so in every
cycle the read and the write fall in different banks and each bank needs
one port. The add is carry-split over two stages, and the compare of the
two cells of a pair, which the peak search needs, is made in halves over
the last two. The first block of a bin sets the bin's exponent. Each later
block aligns the cells and the new powers to the larger exponent and adds
them with saturation.

The peak of a bin is found during the pass of its last block. Its second
peak and noise floor need the peak, so they are found by a scan that reads
the same cells while the first block of the next bin overwrites them. The
scan runs two cycles behind the accumulator. Only the last bin of a job
needs a pass of its own (``N / 2`` cycles). A cell within the exclusion
window of the peak is replaced in the noise sum by the cell half a block
away, so the mean is a shift by ``log2 N``. The best bin is found by
comparing the peaks on the common power scale exactly.

6.7 Spectrum cache
------------------

The spectrum cache holds ``2 FFT_MAX_POINTS`` points of 8-bit I and Q, four
points a word (8,192 x 64 in the default build). Slot ``s`` of size ``N``
holds points ``s N`` to ``(s + 1) N - 1``. A table of 16 slot numbers keeps
a valid bit, the size and the exponent of each. A build first clears every
slot that shares a point with the one it writes, and sets the valid bit of
its own slot after the second frame is stored. A search reads and a build
writes, never both in one job, so the RAM has one port.

The spectrum cache, the snapshot RAM and each accumulator bank are split
into groups of at most 2,048 words (eight macros). Each group registers the
access in copies of its own, so no flop drives the pins of more than eight
macros. The register adds one cycle, so read data follows its request by
two cycles (three for the snapshot job port, whose response is registered).

6.8 Records
-----------

A search writes one bin record per bin when ``BIN_RECORDS`` is set and a
summary record at its end. Every other job ends with a job record. The
records unit takes every bin result, also with bin records off, and waits
only while its record waits for the ring. The stream starts a bin only while
at most six bins are started and not taken, and the last bin only while at
most four are, so every finished result has a place in the five-entry result
queue. While the search path drains after an abort or restart, the records
unit takes and drops every bin result and the summary. The final record is
held until the ring writer takes it, and ``BUSY`` clears then.

7 Measurement and time
======================

The measurement and time unit (``kg_time``) has a core half and an ADC half.
The core half sets TICs, tracks the channels pending on them and writes
every record of the measurement ring. The ADC half tags the event input and
runs the PPS generator on the receiver count.

7.1 TIC generation
------------------

A TIC is a receiver count ``T`` that is a multiple of 8, so every sub-band
has a sample exactly at it, with index ``T / D_b``. Channels on different
sub-bands thus latch at one instant, although each is processed at a
different time. Two TICs are at least 8,192 counts apart (one G1 block), so
no block of any sub-band holds the samples of two TICs. ``kg_time_tic`` sets
a TIC from ``TIC_NOW`` or from the armed count, moved by this spacing rule
and placed at least 64 counts after the newest sample received. The 64-bit
sums and compares are split into halves over two cycles. The unit has two
slots, and a TIC that would be set while both are busy is refused.

7.2 Pending channels and latch records
--------------------------------------

When a TIC is set, ``kg_time_pending`` takes the active channels as its
pending vector. It then drops each channel that proves to start after the
TIC sample: one whose write-back reports no latch and a next sample past the
TIC sample, and one still waiting for a block that holds or follows the TIC
sample. A write-back that latched clears the channel's bit for the oldest
TIC it is pending on. A channel that stops before its TIC sample owes a 'not
latched' record. Each event is compared with the TIC sample of both slots
over two cycles and applied in the third. A new TIC reaches the slots a
cycle after the generator sets it, and the slots and the record merge take a
timebase restart a cycle after the generator, which sets no TIC in the
restart cycle. The TIC completes when its vector
is empty, the core has received sample ``T`` and the completion of the TIC
before it is written.

The engines make the latch records. ``kg_sched_tic`` splits them off the
engine record queues, serving the lowest engine first, and hands them to the
time unit, so they never reach the dump ring. The record merge
(``kg_time_merge``) matches each latch record to its slot by ``T``, fills in
the TIC number, and drops a record whose TIC is no longer live. It builds the
'not latched' records from the owed bits, and orders the records of the
measurement ring: completions first, then a timebase record once the TICs
its restart aborted are out, and event tags and PPS records ahead of the
bursts of latch records, because their FIFOs are small. The merge takes a
latch record only into an empty register, so no path runs from the ring back
into the engines. A full measurement ring therefore holds the latch records
and, through them, the engines.

7.3 Events and PPS
------------------

The event input passes a two-flop synchronizer in the ADC domain
(``kg_time_event``). A rising edge is tagged with the count of the ADC edge
at which the synchronizer first sampled it high, and offered to the event FIFO
(8 entries) only when the FIFO can take it. A tag that finds it full is
counted as dropped.

The PPS generator (``kg_time_pps``) keeps the ideal time of its next edge as
a receiver count with a 32-bit fraction, and places the edge at the first
count at or after it. The ADC period is 12.2 ns, so its full-width sums and
compares each take one cycle. Its settings and commands come from
``kg_time_pps_link`` over one handshake crossing. The link sends the
settings whenever they differ from the last copy sent, so the ADC side ends
with the current values however the writes fall, and a disarm goes first
after a core reset. Each edge writes a record into the PPS FIFO (2 entries).
The dropped counts of both FIFOs return to the core through a handshake
crossing.

8 DMA, registers and interrupts
===============================

The AXI4 manager has a 128-bit data bus, a 40-bit address, bursts of up to 16
beats that never cross 4 KB, up to eight reads and eight writes outstanding,
and one ID per stream. It writes four rings (dump, measurement, acquisition
and snapshot). A ring's write pointer advances only when all writes up to it
have had an OKAY response. A full ring holds its writer, and no record is
dropped. A SLVERR or DECERR puts the ring into an error state, in which
every record offered to it is taken, discarded and counted, so that an error
does not stall the channels behind the ring. The error state lasts until
firmware sets ``ENABLE`` again. A ring that firmware keeps disabled outside
the error state holds its writer like a full ring. Reads load the code
memory and the snapshot RAM. A load stops at its first failing beat, and the
words of the beats before it stay written.

The AXI4-Lite subordinate holds the register map, the command push
registers, the indirect windows for channel configuration, the bandwidth
table and the Doppler list, and the interrupt registers. The four interrupt
outputs are level signals for rings, acquisition, time and errors.

9 Resets and clock loss
=======================

9.1 Core reset
--------------

A core reset drops all channels and jobs, empties the command queue and
returns the ring pointers to zero. No port accepts a transfer while the logic
behind it is in reset. After the reset the core side keeps ingest closed, and
it runs the restart handshake of section 9.2 with the ADC side once firmware
sets ``SAMPLE_CTRL.ENABLE``. A restart takes place only while ``ENABLE`` is
set, and a write of ``ENABLE`` = 1 while it is set causes no restart.

In the acquisition engine every group of registers except the job
sequencer takes the core reset one cycle late from a register of its own
(``kg_clear_tree``), so no flop drives the reset of the whole engine. The
sequencer takes the core reset directly, so a START or ABORT in the first
cycle after the release is taken as in any other cycle, and a job it starts
reaches the other groups two cycles later, after they have cleared. The
engine's ports are held quiet from the first cycle of the reset until one
cycle after its release. The search path
is cleared the same way from copies that are loaded a cycle ahead of the
clear, so its timing is unchanged.

9.2 Restart handshake
---------------------

The restart is a four-phase handshake on the restart request (core to ADC)
and acknowledge (ADC to core), with the restart count as a handshake word.
It runs in the following steps.

1. The core side closes ingest, clears its FIFO read pointer and drives the
   request low.
2. While the request is low, the ADC side stops writing the FIFO, clears its
   write pointer and drives the acknowledge low.
3. The core holds the request low until it sees the acknowledge low, and then
   raises it.
4. The ADC side answers a high request by writing the restart marker with the
   next sample as the first FIFO entry, sending that sample's receiver count
   as the restart-count word and raising the acknowledge.
5. The core side opens ingest only after it sees the acknowledge high and
   holds a count word that arrived while its request was high.

The ADC side writes the FIFO only while its acknowledge is high, and its
write pointer is zero whenever the acknowledge is low. A count word that
arrives while the core's request is low answers an earlier request and is
discarded. No reset, however short, can be missed, because the core holds its
request low until the ADC side has answered.

9.3 ADC reset
-------------

An ADC reset alone restarts the receiver count and drops the acknowledge.
The ADC side comes out of reset with its write pointer at zero and answers
the request whenever it is high. The core sees the acknowledge fall while
ingest is open as a timebase restart. It stops all channels with the status
TIMEBASE, invalidates the rings, aborts acquisition and runs the handshake
again. The acknowledge stays low for at least one ADC period, which the
core's synchronizer samples about seven times, and the restart cannot be
missed.

9.4 Clock loss
--------------

A stopped ADC clock delivers no samples. The core side flags a lost clock
after a programmed number of core cycles without a sample. Channels keep
their state and wait for samples, and no restart takes place. When the clock
returns, the receiver count continues from where it stopped.

10 Memories
===========

Every array of more than 4,096 bits sits behind ``kg_ram_sp`` (single port)
or ``kg_ram_1r1w`` (one read and one write port). The wrappers tile the ASAP7
fakeram macros, which are single-port with no write mask, and the fakeregfile
macros, which have one read and one write port, and each picks the macro
shape of least area for its size. Smaller arrays are flops. The simulation
models of the macros are written for the project and kept in
``rtl/common/macros/``. The default build holds the RAMs in the following
table, read from the elaborated design.

.. list-table::
   :header-rows: 1
   :widths: 26 14 24 10 26

   * - Memory
     - Wrapper
     - Organisation
     - Kbit
     - Macros
   * - Ring copies
     - ``kg_ram_sp``
     - 2 x 3,072 x 64
     - 384
     - 24 x ``fakeram_256x64``
   * - Configuration
     - ``kg_ram_1r1w``
     - 128 x 832 (four groups)
     - 104
     - 13 x ``fakeregfile_128x64``
   * - Engine state
     - ``kg_ram_1r1w``
     - 128 x 831 (four groups)
     - 104
     - 13 x ``fakeregfile_128x64``
   * - Command stage
     - ``kg_ram_1r1w``
     - 128 x 313 (two groups)
     - 39
     - 5 x ``fakeregfile_128x64``
   * - Loop stage
     - ``kg_ram_1r1w``
     - 128 x 313 (two groups)
     - 39
     - 5 x ``fakeregfile_128x64``
   * - Command and loop slew positions
     - ``kg_ram_1r1w``
     - 2 x 128 x 102
     - 26
     - 4 x ``fakeregfile_128x64``
   * - Command queue entries
     - ``kg_ram_sp``
     - 256 x 112
     - 28
     - 1 x ``fakeram_256x128``
   * - Command status records
     - ``kg_ram_1r1w``
     - 256 x 121
     - 30
     - 4 x ``fakeregfile_128x64``
   * - Command queue channel table
     - ``kg_ram_1r1w``
     - 128 x 80
     - 10
     - 2 x ``fakeregfile_128x64``
   * - Loop state
     - ``kg_ram_1r1w``
     - 128 x 468
     - 59
     - 8 x ``fakeregfile_128x64``
   * - Loop configuration
     - ``kg_ram_1r1w``
     - 128 x 205
     - 26
     - 4 x ``fakeregfile_128x64``
   * - Code memory
     - ``kg_ram_sp``
     - 4,096 x 128
     - 512
     - 16 x ``fakeram_256x128``
   * - Snapshot
     - ``kg_ram_sp``
     - 8,192 x 64 (eight samples a word)
     - 512
     - 32 x ``fakeram_256x64``
   * - Spectrum cache
     - ``kg_ram_sp``
     - 8,192 x 64 (four points a word)
     - 512
     - 32 x ``fakeram_256x64``
   * - Accumulator
     - ``kg_ram_sp``
     - 2 banks x 4,096 x 64 (two cells a word)
     - 512
     - 32 x ``fakeram_256x64``
   * - Transform delay lines
     - ``kg_ram_1r1w``
     - 2 transforms x 6 lines of 128 to 4,096 x 64
     - 1,008
     - 126 x ``fakeregfile_128x64``

The total is about 3,870 Kbit in 120 ``fakeram_256x64``, 17
``fakeram_256x128`` and 180 ``fakeregfile_128x64`` macros. The context RAMs
are grouped by 256-bit rows, each group with its own read address register
(section 4.2). The dump queue, the ring writers' record buffers and the
delay lines of up to 64 positions are flops. The memories scale with the
build parameters. The context, stage, slew, loop and command-queue channel
RAMs follow the channel count, the ring copies follow the engine count, and
the snapshot, delay lines, spectrum cache and accumulator follow the largest
FFT size.

11 Flow control
===============

Units pass data over interfaces with source and sink modports. The links up
to the rings carry a valid signal only. The links after the rings use valid
and ready, and a transfer takes place in a cycle where both are high, with
the source holding its payload until then. The links and what can hold them
are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 26 16 36

   * - Link
     - Source to sink
     - Interface
     - Can be held by
   * - Raw samples
     - ingest to front end and acquisition capture
     - ``kg_if_raw_sample``
     - Nothing (valid only)
   * - Sub-band samples
     - front end to mitigation to rings
     - ``kg_if_band_sample``
     - Nothing (valid only)
   * - Block status
     - rings to scheduler, acquisition and time unit
     - ``kg_if_ring_status``
     - Nothing (levels)
   * - Ring reads
     - engine or capture to ring copy
     - ``kg_if_ring_read``
     - Ring writes, and the capture for engine 0
   * - Stage requests and answers
     - scheduler and command queue
     - ``kg_if_stage``
     - The command queue, which answers once the request's status records
       are taken
   * - Dispatch
     - scheduler to engine
     - ``kg_if_dispatch``
     - An engine whose prefetch slot is full
   * - Write-back
     - engine to scheduler
     - ``kg_if_writeback``
     - The engine-state RAM port
   * - Code reads
     - replica generators and acquisition replica to code memory
     - ``kg_if_codemem``
     - Port arbitration
   * - Dumps, statuses and stops
     - engines, command queue and sequencer to dump queue
     - ``kg_if_record``
     - A full dump queue (two records)
   * - TIC latch records
     - engines to time unit, through the scheduler
     - ``kg_if_record``
     - The time unit's record merge, and through it the measurement ring
   * - TIC progress
     - scheduler and time unit
     - ``kg_if_tic``
     - Nothing (levels and pulses)
   * - Loop input
     - dump queue to loop engine
     - ``kg_if_dump``
     - One record every 32 cycles, four slots, and a record whose channel
       is still in the loop engine
   * - Loop stage writes
     - loop engine to scheduler
     - ``kg_if_loop_stage``
     - Nothing (taken in every cycle)
   * - Transform frames
     - inside the acquisition search path
     - ``kg_if_acq_frame``
     - Nothing (valid only)
   * - Records
     - loop engine, time unit and acquisition to DMA
     - ``kg_if_record``
     - A full or disabled ring, or AXI backpressure
   * - Loads
     - DMA to code memory and snapshot
     - ``kg_if_codemem``, valid/ready
     - Port arbitration, one code-memory write in four cycles
   * - Command push
     - registers to command queue
     - ``kg_if_command``
     - Nothing (a full queue answers SLVERR)

The sample path from the ADC pins to the rings has no ready signal and does
not wait, because an ADC sample cannot be held. The search path inside the
acquisition engine does not wait either, because every unit of it takes two
points a cycle. Everything after the rings can be held by the units
downstream of it, and each chain of holds ends at the AXI4 manager. A dump
ring that firmware does not empty holds the loop engine, the dump queue and
the engines. A full measurement ring holds the latch records and, through
them, the engines. In both cases a hold that lasts long enough stops
channels with OVERRUN. Lost samples are flagged against each channel they
hit and are not lost silently. Event tags and PPS records are dropped and
counted when their FIFOs are full. The acquisition capture reads at a
priority above the engine and cannot fall behind its sub-band.

12 Budgets
==========

The budgets below are computed from the design, and each is followed by the
figure measured on it and the ``make test`` row that measured it.

12.1 Engine occupancy
---------------------

With all 128 channels on L5/E5a, the demand is 128 x 40.92 Msps, or 5.24 G
lane-samples per second. Two engines of eight lanes at 575 MHz offer 9.2 G,
so the correlation alone takes 56.9%. A block of L5/E5a lasts 1,024 /
40.92 MHz = 25.02 us, or 14,389 core cycles, which gives the two engines
28,778 cycles per block period. The following table counts the cycles that
the engines spend per block period, with allowances for the switch and the
split.

.. list-table::
   :header-rows: 1

   * - Item
     - Arithmetic
     - Cycles
     - Share
   * - Correlation
     - 128 channels x 128 words
     - 16,384
     - 56.9%
   * - Block switch allowance
     - 128 x 4 cycles
     - 512
     - 1.8%
   * - Epoch split allowance
     - 128 x 1 cycle, 1,024-sample epochs
     - 128
     - 0.4%
   * - Ring writes
     - 2 copies x (128 + 64 + 32) words
     - 448
     - 1.6%
   * - Capture (L5/E5a)
     - 128 words on engine 0
     - 128
     - 0.4%
   * - Total
     -
     - 17,600
     - 61.2%

Engine 0 carries the capture alone, which puts it at 61.6% and engine 1 at
60.7% when the channels are shared evenly. Both are below the 80% target.
With 1 ms epochs the split is almost free. The loop engine takes no engine
cycle, because a channel that waits for its loop update is simply not
ready.

The measured figures are given in the following table. The target's
condition has acquisition running, and that run has not completed yet.

.. list-table::
   :header-rows: 1
   :widths: 44 30 26

   * - Condition (128 L5/E5a channels, 5 ms of samples)
     - Measured
     - Row of ``make test``
   * - Open loop, acquisition idle
     - 58.5% on each engine, no overrun
     - ``top_occupancy``
   * - Every channel tracking, acquisition idle
     - 58.5% on each engine, no overrun
     - ``top_loop_occupancy``
   * - Acquisition capturing and searching the L5/E5a ring
     - Not measured. The run has not finished inside the runner's 600 s
       limit.
     - ``top_acq_occupancy``

12.2 Overrun margin
-------------------

At the load above, one round of all 128 channels takes 17,600 / 2 = 8,800
cycles, or 0.61 of a block period. A channel is thus dispatched within
one block period of its block completing. Its next block leaves the intact
window seven block periods after it completed (100,723 cycles, or 175 us on
L5/E5a). That leaves about 91,900 cycles (160 us) of stall from downstream
before a channel overruns. With 38.8% of the engines spare, a backlog of
``b`` blocks per channel is worked off in about 1.6 ``b`` block periods.
L1/E1 and G1 blocks last two and four times as long.

A tracking channel also waits for the loop update of its newest dump. The
loop engine writes it about 80 cycles after the dump's intake. At one record
every 32 cycles, the 128 channels' dumps ahead of it in the stream add at
most 4,096 cycles, under a third of an L5/E5a block. ``top_loop_occupancy``
measured a worst dump delay of 1,600 samples over 637 dumps against its
limit of 3,072 samples.

12.3 Acquisition throughput
---------------------------

A 41-bin, 16,384-point search with four noncoherent blocks streams
41 x 4 x 16,384 = 2,686,976 samples. The following table adds up its cycles.

.. list-table::
   :header-rows: 1

   * - Item
     - Arithmetic
     - Cycles
   * - Stream
     - 2,686,976 samples at two a cycle
     - 1,343,488
   * - Training frame
     - 16,384 samples at two a cycle
     - 8,192
   * - Pipeline drain
     - forward and inverse transform, about 8,192 each
     - 16,384
   * - Last-bin scan
     - 16,384 cells at two a cycle
     - 8,192
   * - Total
     -
     - 1,376,256

This gives 2,686,976 / 1,376,256 = 1.952 samples per cycle against the 1.8
target, and 2.39 ms per search. ``acq_engine_throughput`` measured
1,376,553 cycles in ``ACQ_CYCLES``, which is 1.952 samples per cycle, and
``top_acq_throughput`` measured 1,376,551 cycles at the top. The two counts
lie 297 and 295 cycles above the table. The search reads one snapshot word
every four cycles and one spectrum word every two cycles. The snapshot port
has three cycles in four left for loads. Each accumulator bank takes one
access per cycle.

12.4 Code-memory port
---------------------

In one block an engine advances at most 1,024 x 0.5 = 512 chips per
component. With the tap window, the span per component is at most 512 +
2 x 128 = 768 chips, which touches at most seven 128-bit words. Two
components and their two secondary-code words make 16 reads per block. A
block occupies an engine for at least 128 cycles, so one engine uses at most
12.5% of the port, and four engines 50%. A spectrum-build job reads one word
per 128 chips, which at two samples a cycle and at most one chip per sample
is 1.6%. DMA loads are limited to one cycle in four (25%). The worst total is
76.6% with four engines and 51.6% in the default build. With the usual tap
spread of a few chips the span touches six words, and an engine needs 14
reads per block. A slewed job refills its second window as well, and
``replica_port_share_l8`` measured up to 26 reads per job and at most 28 in
any 128 cycles, 21.9% of the port, against one engine's share of 47 reads
in the default build.

12.5 Other loads
----------------

The loop engine takes one record every 32 cycles, which ``loop_throughput``
measured as 400 dumps in 12,768 cycles. Epochs of 1,024 samples on all 128
channels give it one dump every 112 cycles, 28.5% of its rate before the
command status records. They give the dump ring about 330 MB/s, 3.6% of the
9.2 GB/s AXI4 write bandwidth. The rest of its rate drains the status
records at about one in 45 cycles, so 256 waiting records take about 11,500
cycles, 80% of an L5/E5a block, and stage answers wait behind them that
long. The ring's six blocks of slack cover this, and no row measures it. The slew positioner needs at most 1,024
cycles per LFSR slew and serves one slew at a time.

13 Parameters and builds
========================

The block has the build parameters in the following table. Each is tested at
both ends of its range.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default build
     - Layout build
     - Scales
   * - ``NUM_CHANNELS``
     - 16 to 128
     - 128
     - 32
     - Context, stage and loop RAMs, ready and pending vectors
   * - ``NUM_ENGINES``
     - 1 to 4
     - 2
     - 1
     - Engines, replica generators, ring copies
   * - ``NUM_LANES``
     - 4 or 8
     - 8
     - 8
     - Lanes per engine (four lanes take two cycles per word)
   * - ``FFT_MAX_POINTS``
     - 4,096 to 16,384
     - 16,384
     - 4,096
     - Snapshot, FFT delay lines, spectrum cache, accumulator

The default build is synthesized and timed in full by ``make synth``. The
layout build is taken through place and route by ``make pnr``. Both use the
same configuration and SDC in ``syn/``, and only the parameters differ.

The occupancy target applies to the default build. At 80% occupancy, each
lane carries at most 0.8 x 575 / 40.92 = 11.2 L5/E5a channels, before the
switch and split overheads. A one-engine, four-lane build carries
about 45 L5/E5a channels, or twice as many on L1/E1.

