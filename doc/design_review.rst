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
but is listed among the README's known issues, and planned where the unit
that the test needs is not built yet. The findings are listed in the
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
