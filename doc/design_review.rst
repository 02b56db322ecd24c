Design review
=============

The plan was reviewed before any RTL was written by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show. A second review of the plan added cases R1 to R6.
Each row gives the failing case, its severity, the fix now in
``doc/interface.rst`` or the design, and the test or run that covers it. A
cover entry marked *planned* names a test that does not exist yet or does not
yet pass, so the case is not yet shown to be fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With H = 24 a pulse at 100 opens a hit and a second pulse's leading
       edge at 123 counts as pile-up while its channel trigger at 124 opens
       another hit, so two pulses are counted three times.
     - high
     - One arrival detector per block, one outcome per arrival in a fixed
       order. Channel triggers only qualify channels.
     - planned: lane test of pairs straddling the end of busy at -2 to +2
       instants, and the arrival identity in ``kgl_lane_chk``
   * - 2
     - With m1 = 32, L = 16, G = 12 and H = 24 a second pulse at 26 opens a
       hit before the first hit's pick at 28.
     - high
     - ``Heff = max(H, G + L + 1, m + d + 1)`` from the active settings.
     - planned: lane test of pairs just below and above Heff, single and
       double MWD
   * - 3
     - H = 240 plus the lane pipeline makes every single of the block late.
     - medium
     - Heff is at most 192 instants, and ``doc/design.rst`` gives the latency
       budget.
     - planned: latency assertion in ``kgl_admit_chk``, top-level run at the
       longest hold-off with 32 blocks
   * - 4
     - During a head refill the merge releases another block's later single
       first, or releases a head twice.
     - high
     - Head and prefetched second register per block, discard of results of
       popped blocks, hold while a non-empty block shows no head.
     - planned: ``tb_kgl_merge`` backlog case, order assertion, formal order
       proof at 4 blocks
   * - 5
     - A delayed pair whose original comes before the copy gets a time
       difference near -2D.
     - high
     - A is always the delayed single, and the difference is
       ``t(B) - t(A) - 64*DELAY``.
     - planned: ``tb_kgl_coinc`` directed delayed pairs, model self-test
   * - 6
     - A locked snapshot waits while the ring wraps onto it, and a later
       snapshot joins samples from before and after a writer stop.
     - high
     - Replaced by R3: the ring never stops, and snapshots are copied into a
       packet buffer. A snapshot never spans a clear.
     - planned: snapshot run checked against the generator
   * - 7
     - A sync that loads the time base with singles in flight makes them look
       far in the future.
     - high
     - Sync only with the run bit clear and the chip idle, otherwise counted
       and ignored.
     - planned: top-level sync test during a run, after the run with singles
       in flight, and idle
   * - 8
     - A missed sample or a window change leaves the running sums wrong for
       good.
     - high
     - Clear and settle after every relock and apply.
     - planned: lane test with a tag error and a window change in mid-traffic
   * - 9
     - Changing D, W or the policy at a frame mark loses or duplicates pairs.
     - high
     - Coincidence settings and coarse offsets are run-static and refused
       with ``pslverr`` during a run.
     - planned: top-level run-static write test
   * - 10
     - A coarse offset change at a commit puts a block's new singles behind
       its old ones in the buffer.
     - medium
     - Covered by the run-static rule of 9.
     - planned: the test of 9 includes a coarse offset
   * - 11
     - Singles-list and snapshot drops were counted in the accounting sum as
       well as the singles themselves.
     - medium
     - Accepted means written into the buffer. Output drops are reconciled
       separately.
     - planned: target-2 run and a throttled-link reconciliation run
   * - 12
     - A 4-block layout is well over 40,000 cells.
     - low
     - ``make pnr`` runs unit by unit from a 4-block configuration and
       ``make synth`` times the full chip.
     - planned: ``make synth``
   * - R1
     - A pulse late in busy (38 of H = 40, m = 32, d = 4) does not extend
       busy, and the next pulse at 44 opens a hit whose pick still contains
       the first one's MWD response, unflagged.
     - high
     - A protection interval of ``m + d`` instants restarts at every arrival.
       An arrival inside it is a pile-up arrival, and it blocks baseline
       windows.
     - planned: lane test with the three-pulse case
   * - R2
     - The delayed window took copy-of-i with original-of-j and
       copy-of-j with original-of-i, so it counted randoms twice.
     - high
     - Delayed pairs are reported only when the block of the copy is below
       the block of the original.
     - planned: ``tb_kgl_coinc`` random rate case, model self-test
   * - R3
     - A ring that stops for a locked snapshot holds about one snapshot, so
       the snapshot weights have almost no effect.
     - high
     - The ring keeps running and snapshots are copied into a 256-word packet
       buffer per block.
     - planned: target-3 run with unequal weights
   * - R4
     - The time base phase was free against the lane tags, so a block's time
       could move by one sample after each reset.
     - medium
     - An accepted sync restarts the phase as well as loading the count, and
       sync must be in a fixed relation with the channel-0 tags.
     - planned: top-level test with skewed lanes and two resets
   * - R5
     - A run-static write just after the run bit clears changes D or an
       offset while singles are still in flight.
     - high
     - Run-static writes need the run bit clear and the chip idle.
     - planned: top-level run-static write test
   * - R6
     - A hit with no qualified channel, or no crossing on its timing channel,
       had neither a time nor a counter.
     - high
     - Such a hit is dropped and counted in ``NO_TIME``, which is part of the
       accounting sum.
     - planned: lane test with a pulse below every channel threshold

Points that held when worked through: the history RAM slot schedule, the
block builder's skid buffers, the link budget, two beats per single, and the
kill-all and highest-energy outcomes on doubles and triples.
