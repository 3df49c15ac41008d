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
     - Pulse blanker, two adaptive notches per sub-band, 4-bit requantizer,
       power and blanking statistics
   * - Sample rings
     - ``ring``
     - core
     - One ring per sub-band, copied per engine, block tags and read ports
   * - Context store and scheduler
     - ``sched``
     - core
     - Channel contexts, command queue and stages, slew positioner, block
       dispatch, ownership, TIC pending vectors
   * - Replica generator
     - ``replica``
     - core
     - LFSR and memory codes, secondary codes, subcarriers, tap replicas
   * - Code memory
     - ``codemem``
     - core
     - 512-Kbit code RAM shared by the replica generators and DMA loads
   * - Correlator engine
     - ``corr``
     - core
     - Eight lanes, carrier NCO with 64-phase replica, six taps, 32-bit
       accumulators, epoch split, TIC latch
   * - Loop engine
     - ``loop``
     - core
     - CORDIC discriminators, loop filters, C/N0 and lock detection,
       bump-jump monitor, Tong search, bypass
   * - Acquisition engine
     - ``acq``
     - core
     - Capture mixer and decimator, snapshot RAM, forward and inverse FFTs,
       spectrum cache, noncoherent accumulation, peak search
   * - Measurement and time
     - ``time``
     - ADC and core
     - TIC generation, event tags, PPS with quantization error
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
   * - Event tags
     - ``kg_async_fifo``
     - ADC to core
     - Receiver count of each event edge, 8 entries
   * - PPS edges
     - ``kg_cdc_handshake``
     - ADC to core
     - Receiver count and quantization error of each edge
   * - AGC words
     - ``kg_cdc_handshake``
     - core to ADC
     - Two 8-bit gain words
   * - PPS settings
     - ``kg_cdc_handshake``
     - core to ADC
     - Period, fraction, phase step and pulse width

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

Each sub-band has a chain of pulse blanker, first notch, second notch
and requantizer, in that order. The blanker zeroes a sample whose magnitude
estimate exceeds a threshold, and the samples of the hold count after it.
Each notch is a complex first-order adaptive notch whose centre tracks the
strongest narrowband component by a sign-gradient update. The requantizer
maps each component to a 4-bit signed value with a fixed or adaptive scale.
Power before and after mitigation, blanking counts and notch frequencies are
latched once per window for firmware.

3.4 Sample rings
----------------

Each sub-band ring holds 8,192 samples as 1,024 words of eight samples (64
bits). A block is 128 words and starts at a sample index that is a multiple
of 1,024. The ring publishes the index ``B_b`` of the newest complete block
of each sub-band on ``kg_if_ring_status``. Block ``B_b + 1`` arrives into
slot ``(B_b + 1) mod 8``, which held block ``B_b - 7``, so the intact blocks
are ``B_b - 6`` to ``B_b``.

Each slot carries the index of the block it holds, and the tag changes with
the first word of a new block. A reader checks the tag of its slot at the end
of a block read, which detects a slot that was overwritten during the read.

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

4.1 Blocks and ownership
------------------------

A channel is tied to one sub-band and moves through that sub-band's blocks
in order. Its context holds the index of its next block and, for its first
block, the start sample from which lanes are enabled. The scheduler marks a
channel ready when it is active, its next block is complete, its staged
update is ready (including any slew position), no loop update is pending for
it and it is not held.

The ready set is a register vector of one bit per channel. The pick is
round-robin in two classes, and channels at least four blocks behind go
first. It is pipelined over two cycles, and a channel is marked held in the
cycle it is picked, so a pick still in the pipeline is masked from the next
one. A held channel stays held until the engine's write-back of its context
has been committed and the dumps of its block have entered the ordered dump
queue. The scheduler does not read the state of a held channel, and a
channel's dumps cannot overtake each other when it moves between engines.

A channel whose next block is older than ``B_b - 6`` at dispatch has lost
samples. It is stopped with the reason OVERRUN, and the same happens when the
engine's end-of-block tag check fails.

4.2 Context store
-----------------

The context is split by writer, because the RAMs have no write mask. The
following table lists the four context RAMs.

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
     - Command unit only
   * - Loop stage
     - Rates, slew, mode and bandwidth entry for a named epoch, each with a
       valid bit
     - Loop engine only

The two stages are merged when the block is dispatched, with a fixed
precedence. Command fields override loop fields, and loop fields apply only
when the mode of the epoch, after its commands, is tracking or Tong search.
Each engine prefetches the context of its next dispatch while it works on
the current block, so the RAM latency is hidden.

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
the lanes before the boundary under the old epoch's state and then dumps the
accumulators. The second pass enables the remaining lanes under the new
epoch's state, with the staged update applied. The carrier phase of the
boundary lane, whole cycles included, is the starting point of the second
pass, so no carry is lost at the split. The split costs one cycle per epoch.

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

Each engine has one replica generator and the acquisition engine has another.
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

4.5 Commands
------------

The command queue holds 256 entries in one RAM, linked into one list per
channel, with a free list. A command that fails a check on entry is rejected
at once, and a push into a full queue is refused with SLVERR and counted.

Before a channel is dispatched, the command unit moves each queued command
that names the channel's next epoch into its command stage. The engine
applies the stage at the split group, all fields together. A command whose
epoch has already begun, or whose block was dispatched before the command
reached the stage, ends as late. Each command ends in one status record. A
command that names an epoch at least two epochs ahead of the channel's
current epoch when it is pushed is never late.

When a channel stops for any reason, the command unit retires each of its
queued commands with the status STOPPED and frees the entries. The
epoch-order check restarts with each START. A START names the start sample,
and the phases and rates at that sample come from the configuration. Handover
from acquisition is a START that firmware computes from an acquisition
record.

4.6 Code slews
--------------

A slew is applied at an epoch boundary, where the chip index is zero. For an
epoch of ``M`` primary periods of ``L`` chips and a slew of ``s`` whole chips,
with ``s = q * L + r`` and ``0 <= r < L``, the chip index becomes ``r`` and
each secondary index moves by ``q`` modulo its length. The epoch that starts
there has ``M * L - (s mod (M * L))`` chips left. If that is below the
sub-band's minimum epoch length, the epoch is lengthened by ``M * L``. Epoch
boundaries stay on the data-bit grid after forward and backward
slews, and no slewed epoch is shorter than 1,024 samples. The handling of the
1/256-chip part of a slew is given in the interface specification.

Because the chip index is zero at the boundary, the LFSR state after a slew
depends only on ``r``. When a slew is staged, a positioner in the scheduler
steps a copy of the initial LFSR states sixteen chips per cycle (at most
1,024 cycles), and the channel is not ready until the position is done. The
engine loads the result at the split group. A memory code needs no
positioning.

5 Loop engine
=============

Dumps leave the engines through one ordered queue into the loop engine and
then to the DMA. For a channel in tracking mode, the loop engine computes the
rates for epoch ``e + 2`` from the dump of epoch ``e`` and writes them to the
loop stage. A channel with a pending loop update is not dispatched, and the
merge rule of section 4.2 decides between loop and command fields. The
result does not depend on how the engines are timed. The engine sustains one
dump every 32 cycles.

One pipelined CORDIC serves all discriminators, in circular vectoring mode
for the four-quadrant arctangent and magnitude and in linear mode for
division. The discriminators are the Costas and four-quadrant PLL, the FLL
cross-dot and the normalized early-minus-late DLL. The carrier loop is a
third-order PLL aided by a second-order FLL, and the code loop is a DLL aided
by the carrier rate times the channel's code-to-carrier ratio. Coefficients
come from a firmware table of bandwidth entries, chosen by the C/N0 estimate.
The lock detectors are a PLL phase-lock indicator and a C/N0 threshold.

The bump-jump monitor counts epochs in which the very-early or very-late
magnitude exceeds the prompt magnitude, and at its limit it stages a slew of
that tap's offset. Tong-search mode replaces the loops by a Tong counter on
prompt power. On detection it switches the channel to tracking. On dismissal
it stages a slew of the programmed step. Bypass mode leaves the rates to
firmware commands, for external vector tracking.

A slew from the loop engine is staged for epoch ``e + 2`` while epoch
``e + 1`` is already running, so the dump of ``e + 1`` still comes from the
old code position. The staged slew carries the number of the epoch
it applies to, which is the first epoch that runs wholly after it, and the
loop state keeps that number. After a dismissal the Tong counter ignores the
dumps of all earlier epochs.

6 Acquisition engine
====================

The acquisition engine captures samples into the snapshot RAM and searches
them. The snapshot holds four times the largest FFT (65,536 samples in the
default build). The capture source is a sub-band ring through the
acquisition read port, or the raw ADC codes. For a search, the capture passes
through a programmable 32-bit mixer and a fractional integrate-and-dump
decimator, so that ``N`` samples span the coherent interval. A snapshot can
also be written to the snapshot ring or loaded from memory.

A search runs one Doppler bin after another from the firmware Doppler list.
For each bin and each of ``K`` noncoherent blocks, the stream runs at two
samples per cycle through the Doppler mixer, the forward FFT (decimation in
frequency, bit-reversed output), the product with the conjugate code
spectrum (stored in bit-reversed order), the inverse FFT (decimation in time,
natural output), the squared magnitude and the accumulator. The forward and
inverse FFTs are separate radix-2^2 pipelines, so frames follow each other
without gaps. ``N`` is any power of two from 1,024 to the built maximum.

Block floating point works per frame. Each radix-2^2 stage pair scales by a
shift chosen from the peak magnitude that the previous frame reached at that
point, and the frame's exponent travels with it. A value that still
overflows saturates and sets a flag in the result. A training frame, which is
discarded, sets the shifts at the start of a job. Frames are aligned to a
common exponent before they are accumulated.

The accumulator holds ``N`` 32-bit cells in two banks by pair index. The
read-modify-write distance is odd, and a read and a write do not meet in one
bank. The maximum of a bin is found during its last accumulation pass. Its
second peak (the largest cell more than a programmed window from the maximum,
circularly) and its noise floor (the mean of the other cells) are found while
the first pass of the next bin reads the same cells. Only the last bin needs
a separate scan. The engine writes a record per bin if enabled, and a summary
record for the job.

The spectrum cache holds 32,768 points (two spectra of 16,384 points, or more
smaller ones) of 8-bit I and Q with one exponent per spectrum. A
spectrum-build job runs the acquisition replica generator at the decimated
rate through the forward FFT twice, first to find the exponent and then to
store the spectrum.

7 Measurement and time
======================

A TIC is a receiver count ``T``, periodic or set by firmware, and later than
the newest sample already captured. ``T`` is rounded up to a multiple of
8 before it is distributed. Each sub-band then has a sample at ``T`` itself,
sample ``T / D_b``, and the records report the rounded count. Channels on
different sub-bands latch at one instant, although each is processed at a
different time.

The pending vector of a TIC holds the active channels whose start sample is
at or before their sub-band's TIC sample. Each engine compares the groups it
processes with the pending TIC. On the lane that holds the TIC sample, it
latches the code phase, the carrier phase with its whole-cycle count, and
both rates, as they stand at that sample before it is correlated, and sends
a measurement record. A bit is cleared when its channel latches, or when the
channel stops first, which sends a 'not latched' record. A completion record
follows when the vector is empty. Two TICs can be pending at once.

The event input is synchronized in the ADC domain and tagged with the
receiver count less the fixed synchronizer delay. The tags cross through a
small asynchronous FIFO to the measurement ring. The PPS generator runs in
the ADC domain on the receiver count. Its period of whole ticks and a 32-bit
fraction, its one-shot phase step and its pulse width are set by firmware
through handshake crossings. The quantization-error word gives the fraction
of a tick by which the edge is late, and it is valid before the edge.

8 DMA, registers and interrupts
===============================

The AXI4 manager has a 128-bit data bus, a 40-bit address, bursts of up to 16
beats that never cross 4 KB, up to eight reads and eight writes outstanding,
and one ID per stream. It writes four rings (dump, measurement, acquisition
and snapshot). A ring's write pointer advances only when all writes up to it
have had an OKAY response. A full ring holds its writer, and no record is
dropped. Reads load the code memory and the snapshot RAM.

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
behind it is in reset. After the reset the core side keeps ingest closed and
runs the restart handshake of section 9.2 with the ADC side. A restart also
runs when firmware re-enables the sample path.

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
macros, which have one read and one write port. Smaller arrays are flops.
The simulation models of the macros are written for the project and kept in
``rtl/common/macros/``. The default build holds the memories in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 26 14 22 12 26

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
   * - Engine state
     - ``kg_ram_sp``
     - 128 x 1,024 (4 banks)
     - 128
     - 8 x ``fakeram7_64x256``
   * - Configuration
     - ``kg_ram_sp``
     - 128 x 512 (2 banks)
     - 64
     - 4 x ``fakeram7_64x256``
   * - Command stage
     - ``kg_ram_sp``
     - 128 x 256
     - 32
     - 2 x ``fakeram7_64x256``
   * - Loop stage
     - ``kg_ram_sp``
     - 128 x 256
     - 32
     - 2 x ``fakeram7_64x256``
   * - Command queue
     - ``kg_ram_sp``
     - 256 x 128
     - 32
     - 1 x ``fakeram_256x128``
   * - Loop state
     - ``kg_ram_sp``
     - 128 x 512 (2 banks)
     - 64
     - 4 x ``fakeram7_64x256``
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
   * - FFT delay lines
     - ``kg_ram_sp``
     - 2 FFTs x about 16,384 x 32
     - 1,024
     - about 64 x ``fakeram_256x64``
   * - Spectrum cache
     - ``kg_ram_sp``
     - 8,192 x 64 (four points a word)
     - 512
     - 32 x ``fakeram_256x64``
   * - Accumulator
     - ``kg_ram_sp``
     - 2 banks x 4,096 x 64
     - 512
     - 32 x ``fakeram_256x64``
   * - Dump queue
     - ``kg_ram_1r1w``
     - 64 x 512
     - 32
     - 8 x ``fakeregfile_64x64``
   * - DMA write and read buffers
     - ``kg_ram_1r1w``
     - 2 x 128 x 128
     - 32
     - 4 x ``fakeregfile_128x64``

The total is about 3.9 Mbit. An FFT delay line is read and written in
each cycle, and a line longer than 128 samples is a single-port RAM of
twice the sample width, written on one cycle and read on the next. The
context RAMs are banked by 256-bit row, and a whole context is read or
written in one cycle. The memories scale with the build parameters. The
context, stage and loop RAMs follow the channel count, the ring copies
follow the engine count, and the snapshot, FFT, spectrum and accumulator
memories follow the largest FFT size.

11 Flow control
===============

Units pass data over interfaces with source and sink modports. The links up
to the rings carry a valid signal only. The links after the rings use valid
and ready, and a transfer takes place in a cycle where both are high, with
the source holding its payload until then. The links and what can hold them
are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 22 16 38

   * - Link
     - Source to sink
     - Interface
     - Can be held by
   * - Raw samples
     - ingest to front end
     - ``kg_if_raw_sample``
     - Nothing (valid only)
   * - Sub-band samples
     - front end to mitigation to rings
     - ``kg_if_band_sample``
     - Nothing (valid only)
   * - Block status
     - rings to scheduler and acquisition
     - ``kg_if_ring_status``
     - Nothing (levels)
   * - Ring reads
     - engine or capture to ring copy
     - ``kg_if_ring_read``
     - Ring writes, and the capture for engine 0
   * - Dispatch
     - scheduler to engine
     - valid/ready
     - An engine whose prefetch slot is full
   * - Write-back
     - engine to scheduler
     - valid/ready
     - The engine-state RAM port
   * - Code reads
     - replica generator to code memory
     - valid/ready
     - Port arbitration
   * - Dumps and statuses
     - engines and command unit to dump queue
     - valid/ready
     - A full dump queue
   * - Loop input
     - dump queue to loop engine
     - valid/ready
     - The loop pipeline, one dump per 32 cycles
   * - Loop stage writes
     - loop engine to scheduler
     - valid/ready
     - The loop stage RAM port
   * - Records
     - loop engine, engines, time unit and acquisition to DMA
     - valid/ready
     - A full ring or AXI backpressure
   * - Loads
     - DMA to code memory and snapshot
     - valid/ready
     - Port arbitration
   * - Command push
     - registers to command unit
     - valid/ready
     - Nothing (a full queue answers SLVERR)

The sample path from the ADC pins to the rings has no ready signal and does
not wait, because an ADC sample cannot be held. Everything after the rings
can be held by the units downstream of it, and each chain of holds ends at
the AXI4 manager. A ring that firmware does not empty holds the loop engine
or the engines, and a hold that lasts long enough stops channels with
OVERRUN. Lost samples are flagged against each channel they hit and are not
lost silently. The acquisition capture reads at a priority above the engine
and cannot fall behind its sub-band.

12 Budgets
==========

The figures in this section are computed from the design. The measured
values come from ``make test``, through the engine busy counters and the
testbench's cycle count of a search job.

12.1 Engine occupancy
---------------------

With all 128 channels on L5/E5a, the demand is 128 x 40.92 Msps, or 5.24 G
lane-samples per second. Two engines of eight lanes at 575 MHz offer 9.2 G,
so the correlation alone takes 56.9%. A block of L5/E5a lasts 1,024 /
40.92 MHz = 25.02 us, or 14,389 core cycles, which gives the two engines
28,778 cycles per block period. The following table counts the cycles that
the engines spend per block period, worst case.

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
   * - Block switch
     - 128 x 4 cycles
     - 512
     - 1.8%
   * - Epoch split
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

The switch allowance is four cycles between the last group of one block and
the first group of the next, which is enough because the context and the
replica window are prefetched. Engine 0 carries the capture alone, which
puts it at 61.6% when the channels are shared evenly. Both are below the
80% target. With 1 ms epochs the split costs 3.2 cycles per block period
instead of 128. A TIC costs no cycle.

12.2 Overrun margin
-------------------

At the load above, one round of all 128 channels takes 17,600 / 2 = 8,800
cycles, or 0.61 of a block period. A channel is thus dispatched within
one block period of its block completing. Its next block leaves the intact
window seven block periods after it completed (100,723 cycles, or 175 us on
L5/E5a). That leaves about 91,900 cycles (160 us) of stall from downstream
before a channel overruns. With 38.8% of the engines spare, a backlog of
``b`` blocks per channel is worked off in about 1.6 ``b`` block periods. A
run of 5 ms of L5/E5a samples (about 200 blocks) has no overrun unless a
downstream hold lasts longer than that margin. L1/E1 and G1 blocks
last two and four times as long.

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
     - forward and inverse FFT, 8,192 each
     - 16,384
   * - Last-bin scan
     - 16,384 cells at two a cycle
     - 8,192
   * - Total
     -
     - 1,376,256

This gives 2,686,976 / 1,376,256 = 1.95 samples per cycle against the 1.8
target, and 2.39 ms per search. The search reads one snapshot word every
four cycles and one spectrum word every two cycles. The snapshot port has
three cycles in four left for capture and DMA. Each accumulator bank
takes one access per cycle.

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
reads per block.

12.5 Other loads
----------------

Epochs of 1,024 samples on all 128 channels give the loop engine one dump
every 112 cycles, 28.5% of its rate, and the dump ring about 330 MB/s, 3.6%
of the 9.2 GB/s AXI4 write bandwidth. The slew positioner needs at most
1,024 cycles per LFSR slew and serves one slew at a time.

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
same configuration and SDC in ``syn/``, and only the parameters differ. At
16 channels the two stage RAMs hold 4,096 bits each and become flops.

The occupancy target applies to the default build. At 80% occupancy, each
lane carries at most 0.8 x 575 / 40.92 = 11.2 L5/E5a channels, before the
switch and split overheads. A one-engine, four-lane build carries
about 45 L5/E5a channels, or twice as many on L1/E1.
