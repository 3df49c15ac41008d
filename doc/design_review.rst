.. ==========================================================================
.. design_review.rst : failing cases found in the plan and their fixes
.. ==========================================================================

==========================================
Kalgoorlie-GNSS Baseband: Design Review
==========================================

1 Findings
==========

The plan of the block was reviewed twice, by working concrete cases through
it step by step and recomputing its budgets. Each
finding below is a case that fails on the plan as it then stood. All
fourteen were held for the plan, and each fix is part of the design in
``doc/architecture.rst``. Rows 1 to 8 come from the first review and rows 9
to 14 from the second.

Every finding has a covering test, run by ``make test``. Status reads
passing where the named rows pass today, known failure where a row exists
but is listed among the README's known issues, planned where the unit
that the test needs is not built yet, and specified where the fix is a rule
for firmware stated in the specification. The findings are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 30 16 9

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 1
     - A 41-bin, 16,384-point search needs two snapshot samples and two
       spectrum points per cycle. A snapshot RAM of 65,536 x 8 and a
       spectrum cache of 32,768 x 16 gave one item per cycle each, so the
       search ran at 0.99 samples per cycle at best.
     - Target missed
     - Snapshot RAM and spectrum cache are 8,192 x 64, read once every four
       and once every two cycles.
     - ``acq_throughput``
     - planned
   * - 2
     - The loop engine and the command unit wrote one stage RAM, which has
       no write mask. Interleaved read-modify-writes lost fields, and
       whether a firmware rate or a loop rate won depended on the dump-queue
       depth, so APPLIED could be reported for a rate that never ran.
     - Data corruption
     - Separate command and loop stage RAMs with a valid bit per field,
       merged at dispatch. Command fields win, and loop fields apply only
       when the epoch's mode is tracking or Tong search.
     - ``sched_all_e4`` (merge precedence), ``top_stage_merge`` (planned)
     - passing in the unit
   * - 3
     - A channel handed over with a start sample after the TIC sample was
       pending but never latched or stopped. The TIC never completed, and
       once two TICs were pending no further TIC could be set.
     - Hang
     - Only channels whose start sample is at or before the TIC sample are
       pending. A channel that stops first clears its bit with a 'not
       latched' record.
     - ``top_tic_late_start``
     - planned
   * - 4
     - Block ``B_b + 1`` overwrites the slot of ``B_b - 7``. A channel whose
       next block was ``B_b - 7`` was dispatched onto overwritten samples,
       and a slot tag that changed only at block completion hid it.
     - Data corruption
     - The intact window is ``B_b - 6`` to ``B_b``. The slot tag changes
       with the first word of a new block and is checked at the end of each
       block read.
     - ``ring_engines2`` (slot check against a read in progress), ``sched_all_e4`` (window edge), ``top_overrun``, ``top_overrun_seed7``
     - passing, except ``top_overrun_seed7`` (known failure, a dump lost on overrun)
   * - 5
     - A forward slew at an epoch boundary shortened that epoch, so an epoch
       of 1,024 samples could end twice in one block, and a slew of more
       than one period could leave the channel never dumping again.
     - Data corruption
     - With ``s = q L + r``, the chip index becomes ``r`` and the secondary
       index moves by ``q`` modulo its length. An epoch left below the
       minimum length is lengthened by one epoch length (see also row 9).
     - ``sched_all_e4`` (positioner), ``top_channel_slew_wrap``
     - passing
   * - 6
     - The two-cycle channel pick read the ready vector before the previous
       pick had set its held bit, so two engines that went idle in
       consecutive cycles could both take one channel.
     - Data corruption
     - A channel is marked held in the cycle it is picked.
     - ``sched_all_e4``, ``sched_all_e4_ch16``
     - passing
   * - 7
     - Commands queued for a channel that then stopped (STOP, overrun or
       timebase restart) were never retired. The commands for its restart
       were refused as out of order, and the 256 entries filled until every
       push returned SLVERR.
     - Hang
     - On any stop, each queued command of the channel is retired with the
       status STOPPED. The epoch-order check restarts with each START.
     - ``cmdq_seed1``, ``top_channel_queue_retire``
     - passing
   * - 8
     - The code-memory port was budgeted at a quarter busy with four
       engines, but with 64-bit words it was near 64% before acquisition
       and DMA loads.
     - Minor
     - The code memory is 4,096 x 128, and DMA loads take at most one cycle
       in four.
     - ``sched_codemem``, ``top_load``, ``top_codemem_load`` (planned)
     - passing in part
   * - 9
     - After a slew the epoch kept ``M L - r`` chips, which moves later
       epoch ends off the data-bit grid after a backward slew or one that
       crosses a primary wrap. With ``L = 1,023`` and ``M = 20``, a slew of
       -100 chips ended the epoch after 19,537 chips instead of 100
       (lengthened to 20,560).
     - Wrong result
     - The epoch keeps ``M L - (s mod M L)`` chips, and is lengthened by
       ``M L`` when that is below the sub-band's minimum epoch length.
     - ``sched_all_e4`` (positioner), ``top_channel_slew_wrap``
     - passing
   * - 10
     - The context held only the 32-bit carrier fraction. A TIC latch gave
       no whole cycles, so the carrier phase accumulated between two TICs
       could not be rebuilt once rates had changed at epochs.
     - Wrong result
     - A signed 32-bit whole-cycle count above the fraction advances with
       the NCO carry, split groups included, and is latched with the
       phase. The code phase takes its whole chips from the epoch number
       and chip index.
     - ``top_tic_carrier_cycles``
     - planned
   * - 11
     - A core reset shorter than the ADC side could sample went unseen
       there. The ADC side kept writing, the core restarted its read pointer
       against a running write pointer, and samples were given wrong
       receiver counts.
     - Data corruption
     - Four-phase restart handshake. The core holds its request low until
       the acknowledge is low, the ADC side clears its write pointer while
       the request is low, and the answer carries the restart marker and
       count. An ADC reset drops the acknowledge and is handled as a
       timebase restart.
     - ``ingest_restart_short_reset``
     - passing
   * - 12
     - The 512-chip minimum epoch refused a 1 ms G1 epoch of 511 chips,
       although at the G1 code rate that epoch spans about 10,000 samples.
     - Feature missing
     - An epoch spans at least 1,024 sub-band samples. The largest code
       rate is 0.5 chip per sample on L1/E1 and L5/E5a and 0.25 on G1, and
       the minimum epochs are 512, 512 and 256 chips, also after slews.
     - ``top_g1_short_epoch``
     - planned
   * - 13
     - After a dismissal the Tong counter also scored the dumps of epochs
       that began before the slew took effect, two epochs after the dump
       that caused it. The next cell could be dismissed or detected on the
       power of the old one.
     - Wrong result
     - The staged slew carries its epoch number, and the counter ignores
       dumps until that epoch, the first that ran wholly after the slew.
     - ``loop_tong_dismiss``
     - planned
   * - 14
     - A TIC count that is not a multiple of 8 falls between G1 samples (one
       per 8 counts) and L1/E1 samples (one per 4). Channels on different
       sub-bands latched up to 6 counts (73 ns) apart, and up to 7 counts
       after the count in their records.
     - Wrong result
     - The TIC count is rounded up to a multiple of 8, so every sub-band has
       a sample at it (``T / D_b``), and the records report the rounded
       count.
     - ``top_tic_common_sample``
     - planned

2 Review of the loop, acquisition and time units
================================================

The loop engine, the acquisition engine, the measurement and time unit and
the adaptive notches were reviewed after their RTL was written. Concrete
cases were worked through ``doc/interface.rst`` and, where a fault had to be
shown, through the RTL of these units and their joins in the scheduler, the
engines and the top level, and their budgets were recomputed. Rows 15, 17, 19
and 20 were also run in the simulator, on modified copies of the loop and
acquisition unit testbenches and on a small testbench of the PPS link and its
crossing, none of which are kept in the repository. The other rows were worked by hand and have not been
run. Status reads open while the fault is still in the design, and passing
once the fix is in and its covering test passes.

Each finding is a case that fails on the design as it stands. The findings
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 30 16 9

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 15
     - A search of 2,048 points, one block and eight bins with
       ``BIN_RECORDS`` set, while the acquisition ring stays full for 6,000
       cycles. A bin result comes every 1,024 cycles and the peak unit holds
       only one. The next result overwrites the held one while the ring
       waits (the unit's own assertion ``a_result_not_lost`` fails twice),
       so 6 of the 8 bin records reach the ring.
     - Data corruption
     - The peak unit queues five bin results, and the stream does not
       start the first frame of bin b + 6 until the result of bin b has
       been taken. A bin finishes during the first pass of the next, and
       the last bin, which has no next, starts only while at most four bins
       are open, so every result finds room. The accumulator stages move only with
       input, so the tail of the last frame before a wait stays in them,
       but it closes bin b + 4 at most, never bin b. With the ring ready,
       ``acq_engine_throughput`` still takes 1,376,553 cycles. Section 10.1
       of the specification states the wait.
     - ``acq_engine_ring_full`` (8 one-block bins of 2,048 points, ring held
       full for 6,000 cycles), ``acq_engine_ring_hold``,
       ``top_acq_ring_hold_r1``, ``acq_engine_throughput``
     - passing
   * - 16
     - An epoch of M L = 512 chips at the largest code rate (2^31, 0.5 chip
       per sample), whose epochs start at block offset 1 with a fraction of
       2^30. A SLEW of +224 names epoch e. Then s = 0 and R = 512, so the
       epoch is not lengthened, but the fraction of 0.25 + 0.875 chip
       carries and the epoch starts at 1.125 chips. It ends after 1,022
       samples and e + 1 starts at offset 1,023 of the same block, although
       sections 4.2 and 4.4 promise at least 1,024 samples. The engine finds
       one boundary per block (the distance in ``kg_corr_prep`` and
       ``boundary_done_q`` in ``kg_corr_seq``), so the end of e is not split
       and the dump of e does not sum exactly the samples of e. Any slew with
       a nonzero fractional part that leaves R at the minimum can do the
       same, whether from a command, a bump-jump or a Tong step. What the
       engine does after the missed split was not run.
     - Data corruption
     - The epoch is also lengthened when R equals the minimum and s_f is not
       zero, and so is a first epoch whose remaining length equals the
       minimum with a nonzero start fraction. Every epoch then spans at
       least 1,024 samples at the largest code rate. The positioner, the C
       model and sections 4.7 and 4.9 change together.
     - ``sched_slew_fraction`` checks the positioner's rule against the
       testbench's own model of sections 4.7 and 4.9, and
       ``top_channel_slew_fraction`` checks every dump of this case and of
       slews with a fraction that leave R at the minimum against the C model
       (``top_loop_tong_fraction`` does the same for Tong steps).
     - passing
   * - 17
     - Records of one channel that follow each other in the dump stream. The
       loop intake holds the head record while its channel is locked, which
       lasts from the intake of the record before it until that record's
       write-back about 77 cycles later (126 cycles when it closes a C/N0
       window). 400 dumps of one channel were taken one every 78.5 cycles,
       against one every 32 in section 6.1. With a CARRIER_RATE command on
       every 1,024-sample epoch of 128 L5/E5a channels, a dump and its
       APPLIED record take up to 110 cycles, or 14,080 of the 14,389 cycles
       of a block period (98%), where 32 cycles a record would take 8,192
       (57%).
     - Target missed
     - A channel is locked only by a dump that closes a C/N0 window, from
       its intake until the close is done. The intake keeps each channel's
       window count, so the closing dump is known when it is taken. A
       record taken 32 cycles after the one before it reads the loop state
       80 cycles after that record's intake, which is after its write-back
       at 77, so the intake spacing already orders them. After a closing
       dump the channel still waits 127 cycles, which section 6.1 states.
     - ``loop_same_channel`` (400 dumps of one channel, every gap 32 cycles
       except after a window close)
     - passing
   * - 18
     - A channel in tracking mode and a CARRIER_RATE command naming epoch x.
       The loop update for x, from the dump of x - 2, is overridden by the
       command (section 6.11). The update for x + 1 comes from the dump of
       x - 1, which the loop processes before the command's APPLIED record
       (sections 4.12 and 6.2), so it is worked out from the frequency
       accumulator as it stood before the command. Epoch x runs at the
       command's rate, x + 1 at a rate from the old accumulator, and x + 2
       onward from the command's rate. A CODE_RATE command does the same to
       the code rate.
     - Wrong result
     - A rate command that applies at x also overrides the loop rate of its
       type at x + 1, as sections 6.2 and 6.11 of the specification now
       state. The scheduler's write-back that applies a command rate marks
       the channel with the rate types, and the merge at the next boundary
       drops the loop fields of those types.
     - ``top_loop_rate_command`` (rates and LOOP flags of x and x + 1
       against the C model), ``top_stage_merge``, and the merge reference
       of the scheduler's unit testbench (``sched_all_e4`` and the other
       ``sched_all`` rows)
     - passing
   * - 19
     - Slot 1 holds a valid 2,048-point spectrum. A spectrum build of slot 1
       is started, and ABORT follows a few cycles later. The job ends
       ABORTED from its check states, before the build clears the
       overlapping slots six cycles after START, so slot 1 keeps the old
       spectrum. A later search of slot 1 runs and ends DONE, where section
       10.7 leaves the slot without a spectrum and the search ends
       SLOT_REFUSED. A timebase restart in those cycles does the same.
     - Minor
     - A build that has passed its settings checks still runs its slot
       check when it is stopped, and unless the check refuses it, the slots
       it overlaps are cleared as at a build start.
     - ``acq_engine_abort_early`` (builds stopped 1 to 6 cycles after
       their start, by ABORT and by a restart, each followed by a search of
       the slot)
     - passing
   * - 20
     - A PPS_STEP written among settings writes about 40 core cycles apart
       (PPS_PERIOD, PPS_FRACTION, the step, PPS_WIDTH, PPS_CTRL and
       PPS_FRACTION again). The link sends settings ahead of a step and sends
       them again after each write, and each crossing takes 6 ADC periods,
       so the step reached the ADC side 32.5 ADC periods after its write,
       against 16 in section 11.6. An arm is held back in the same way, so
       a PPS_START written 32 counts ahead can be skipped, which section 11.6
       rules out. The arm case was not run.
     - Minor
     - One transfer carries everything that waits (disarm, settings, start
       and the summed step), and it is loaded only when the crossing is
       free, so any write reaches the ADC side within two crossings, 12 ADC
       periods.
     - ``time_pps_step_behind_settings`` (a step between settings writes
       that keep a settings transfer waiting). The arm case is not run.
     - passing
   * - 21
     - A channel in Tong mode on an epoch of 512 chips (L = 512, M = 1) with
       a step of 256 (one chip). Each dismissal slews by s = 1 at e + 2,
       which leaves R = 511, so epoch e + 2 is lengthened to 1,023 chips. It
       is the first dump that the counter scores after the dismissal
       (section 6.8), and it is held against the same
       ``CH_TONG_THRESHOLD`` as a 512-chip dump. Noise magnitude grows by
       1.41 and the signal by 2, so with the threshold at three times the
       noise standard deviation per component the false-alarm rate of that
       dwell rises from about 1.1% to 10.5%.
     - Minor
     - None in the RTL. Section 6.8 of the specification states that a
       step lengthens the first dwell after each dismissal when it leaves
       the epoch below the minimum (a forward step on an epoch shorter than
       the minimum plus the step, or any backward step), so firmware runs
       Tong search with a forward step on epochs of at least twice the
       minimum or sets the threshold for the longer dwell.
     - None, because the fix is a rule for firmware. ``top_loop_tong`` steps
       one chip forward on 1,023-chip epochs, which lengthens no dwell.
     - specified
   * - 22
     - Section 10 of ``doc/architecture.rst`` lists the dump queue as a
       64 x 512 RAM. The queue in the RTL (``kg_sched_dump_queue``) holds
       two records in flops, so an engine waits for the loop's 32-cycle
       intake as soon as two records are queued.
     - Minor
     - None in the RTL, because the occupancy and overrun targets were
       measured with the two-entry queue. The memory table is corrected.
     - ``top_loop_occupancy`` (128 channels tracking on L5/E5a, 58.5% on
       each engine, no overrun) runs 1 ms epochs. No run uses the shortest
       epoch.
     - open
   * - 23
     - The second replica window of each job slot, filled at the slewed
       tail while the job is prepared, was worked through slews in both
       directions across the primary and secondary wraps, on minimum-length
       and lengthened epochs, at the start sample, with a STOP, with a TIC
       on or next to the slew sample, at an epoch end on a block end, in the
       four-lane build and with memory codes under code-memory loads one
       cycle in four. Only the memory case failed. A memory source unloads
       eight chips when its queue holds at most 32 after a take, and the
       chips land a cycle later, so the 40-chip queue fell to 29 to 31
       while the sequencer issues a pass only with 32 queued. Jobs with
       memory codes of 1,023 to 4,092 chips ran at 0.814 words a cycle in
       ``corr_split_slew_memory_l8`` (``make test``). The replica with one
       window per slot stalls in the same way.
     - Target missed
     - The chip queue of each memory source is 96 deep, a job starts only
       when every memory source has 88 queued, and the replica serves the
       slot in use ahead of the other slot's fill. An epoch end on a
       primary wrap then costs at most one cycle with memory codes, with
       and without a slew, up to a code-memory latency of 12 cycles.
     - ``corr_split_slew_memory_l8``, ``corr_split_memory_l8``,
       ``corr_split_slew_memory_l4``, ``corr_split_memory_latency_l8`` and
       ``replica_port_share_l8``, and
       ``corr_slew_wrap_l8``, ``corr_slew_wrap_l4``,
       ``corr_slew_min_epoch_l8``, ``corr_slew_start_l8``,
       ``corr_slew_stop_l8``, ``corr_slew_tic_l8``, ``corr_slew_tic_l4``,
       ``corr_slew_block_end_l8``, ``corr_slew_memory_l8`` and
       ``corr_slew_memory_l4``, which pass. A copy whose job preparation
       did not wait for the secondary reduction failed
       ``corr_slew_start_l8`` on ``a_slew_secondary_reduced``.
     - known failure

The following cases were worked and showed no fault. A loop update and a
command on one epoch with the dump ring held keep stream order, and a channel
stopped, overrun or hit by a restart with a loop update pending waits for the
stage write, after which a START clears the written mark, so no stale update
is merged. A tracking channel with ``DUMP_ENABLE`` clear still gets its stage
write. 128 channels tracking at the shortest L5/E5a epoch give 128 dumps in
14,389 cycles, or 4,096 cycles of intake (28.5%), and dumps of one channel
are a block apart and never meet the lock. A ring capture reads at most one
word in 8 cycles against one written in 112 on L5/E5a, ahead of engine 0, so
it cannot fall behind. Aborts and restarts in mid-search and mid-build drain
the path and discard bin results. A search cannot meet a rebuild of its slot,
because jobs run one at a time. The snapshot port gives a job one cycle in
four and direct loads the rest. The search budget of 1,343,488 cycles of
stream, 8,192 of training frame, at most 8,352 in each transform and 8,192
for the last-bin scan comes to about 1,376,600 cycles (1.95 samples a
cycle), against 1,376,553 measured by ``acq_engine_throughput``. Saturation
on a strong peak is flagged as specified and was not shown to move the peak.
A TIC cannot fall in a block already in an engine, because ``T`` is at least
``L + 64``, and two TICs 8,192 counts apart never share a block. A full
measurement ring holds each engine at its next latch record, as section 11.4
specifies, so every channel overruns after about seven block periods (175 us
on L5/E5a). An ADC reset aborts pending TICs at the reopening. PPS period
changes apply from the next edge. The notches were worked with a jammer at
the band edge, on blanked samples, across a restart and with an enable
change at a window boundary.

The CORDIC, filter and C/N0 arithmetic, the FFT arithmetic, the event
tagger and the snapshot transfer jobs were not reviewed.

3 Review of the command status path
===================================

The status records of the command queue were moved into a FIFO of 256
records ahead of the dump ring, so that pushes are answered while the ring is
held, and a restart was made to stop channels whose START is still queued and
to name the epoch after the newest dump. This change was reviewed from the
requirements, ``doc/architecture.rst`` section 4 and the command, ring and
record sections of ``doc/interface.rst``, by hand. The findings are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 30 16 9

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 24
     - Section 4.7 said that a START is applied when it reaches the head of
       its queue, while STARTs wait to be taken, so the outcome of a START
       that meets a restart could not be checked.
     - Specification gap
     - Section 4.7 defines when a START is taken and applied, and section
       3.3 which STARTs a restart stops.
     - ``top_channel_restart_start``, ``top_queue_held_restart``
     - passing
   * - 25
     - The channel-stop record after a restart was said to name the epoch
       after the last dump handed on, which no section defined.
     - Specification gap
     - Section 7.5 gives the epoch and next sample of OVERRUN and TIMEBASE
       records.
     - ``sched_restart_cut``, ``top_channel_restart_mid_block``
     - passing
   * - 26
     - Sections 5.1, 5.2 and 5.4 gave the count of ``CMD_LEVEL`` and the
       cycle of the full test in words that disagreed.
     - Minor
     - The three sections were brought into line.
     - ``cmdq_held_status``, ``top_queue_ring_held``
     - passing
   * - 27
     - 256 waiting status records drain at the loop engine's spare rate in
       about 11,500 cycles, which no budget counted.
     - Minor
     - Section 12.5 of ``doc/architecture.rst`` counts it. The ring's slack
       covers it.
     - ``top_queue_status_drain`` measures 12,141 cycles from the ring's
       enable to the last of 270 records, with no overrun
     - passing

Two further cases were worked and showed no fault. A restart that stops a
channel whose START's APPLIED record still waits behind other records cannot
write the channel-stop record first, because a started channel has a stage
request outstanding until the queue has answered it, the answer waits for
the records emitted before it, and a stop waits for that answer. For the same
reason a held stage answer never reaches an idle channel or a later run of
it. ``top_queue_held_restart`` runs the first case, and the assertions
``a_stop_after_answer`` and ``a_request_after_result`` check both.

4 Review of the epoch end on a block's last sample
===================================================

An epoch that ends on the last sample of a block is closed by that block's
job, and the report of the next epoch's stage waits until the channel's next
block is complete, so that each block is read by one job. The start lag of a
channel that becomes active as its sub-band's first block completes was
changed at the same time. The change was reviewed from the requirements,
``doc/architecture.rst`` sections 4 and 12 and the channel, command and
record sections of ``doc/interface.rst``, by hand. The findings are listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 10 30 16 9

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test
     - Status
   * - 28
     - A STOP staged for the epoch after the block end would wait for the
       next block before its APPLIED record, so a timebase closed after the
       STOP would leave the channel active after its FINAL dump.
     - Serious
     - None needed in the design, which ends the job with the stop and
       reports the stage in the stop sequence. Section 4.3 of
       ``doc/architecture.rst`` now says so.
     - ``sched_block_epochs``, ``corr_block_run_l8``,
       ``top_aligned_commands``
     - passing
   * - 29
     - A restart or overrun on the first sample of an epoch whose commands
       were applied at the block end before it can come before or after
       their report, so the same dumps can end with APPLIED or STOPPED.
     - Specification gap
     - Section 4.10 states that either outcome can occur.
     - ``top_aligned_commands``,
       ``top_aligned_commands_layout``
     - passing
   * - 30
     - Slews staged for one epoch on all 128 channels, with 16,383-chip
       codes and the chip index near the end, are positioned one after
       another for up to 131,072 cycles, more than the 100,723 cycles of
       the intact window.
     - Minor
     - None. This holds for any epoch end, not only at a block end, and is
       listed in the README's known issues.
     - None
     - open
   * - 31
     - A START that becomes active in the cycle of its sub-band's first
       completion, or the cycle after, had its lag written over the reset
       of that completion, so it waited about 128 blocks and then overran.
     - Serious
     - The start lag is worked out against the ring state of the cycle in
       which it is written.
     - ``sched_start_first``,
       ``top_start_first_block``
     - passing

Two further cases were worked and showed no fault. A channel whose lag the
first completion resets to 0 while its start block is still ahead is picked
once and cancelled, because stage E tests the block against the ring. A job
that waits behind another while its block leaves the intact window cannot
dump overwritten samples, because every word is checked before it is
correlated.
