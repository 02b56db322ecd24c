Design review
=============

The plan was reviewed before any RTL was written by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show. A second review of the plan added cases R1 to R6.
Each row gives the failing case, its severity, the fix now in
``doc/interface.rst`` or the design, and the test or run that covers it. A
cover entry marked *planned* names a test that does not exist yet, and one
marked *failing* names a test that exists but does not pass yet, so in both
cases the fix is not yet shown to work. Rows C1 to C5 come from the review of
the cascade port plan. Rows R7 to R19 came from the tests
themselves. A case of ``tb_kgl_lane`` runs in the directed lane test
``kgl_lane``, and a case or segment of ``tb_kgl_merge`` or ``tb_kgl_coinc``
in the unit test ``kgl_merge`` or ``kgl_coinc``. Every other test is named
as ``make test`` runs it.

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
     - ``tb_kgl_lane`` cases ``busy_end`` and ``busy_end_reject`` (offsets
       -2 to +2 around ``a + Heff``, flag and reject), and the arrival
       identity ``a_accounting`` with ``a_one_outcome`` in ``kgl_hitdet_chk``
   * - 2
     - With m1 = 32, L = 16, G = 12 and H = 24 a second pulse at 26 opens a
       hit before the first hit's pick at 28.
     - high
     - ``Heff = max(H, G + L + 1, m + d + 1)`` from the active settings.
     - ``tb_kgl_lane`` cases ``holdoff_h_single``, ``holdoff_gap_single``
       and ``holdoff_mwd_single`` (pairs one instant below and at Heff, set
       by each of its three terms in turn), ``holdoff_h_double`` and
       ``holdoff_gap_double``, and the assertion ``a_heff_formula`` in
       ``kgl_hitdet_chk``
   * - 3
     - H = 240 plus the lane pipeline makes every single of the block late.
     - medium
     - Heff is at most 192 instants, and ``doc/design.rst`` gives the latency
       budget.
     - ``kgl_top_holdoff32`` (32 blocks, longest hold-off, no late drop) and
       ``kgl_top_late`` (longest hold-off with the most negative offsets).
       The budget is in ``doc/design.rst``
   * - 4
     - During a head refill the merge releases another block's later single
       first, or releases a head twice.
     - high
     - Head and prefetched second register per block, discard of results of
       popped blocks, hold while a non-empty block shows no head.
     - ``tb_kgl_merge`` backlog cases, the order assertion ``a_order`` in
       ``kgl_merge_chk``, and ``make formal`` (order and release once at 4
       blocks, bounded at depth 14)
   * - 5
     - A delayed pair whose original comes before the copy gets a time
       difference near -2D.
     - high
     - A is always the delayed single, and the difference is
       ``t(B) - t(A) - 64*DELAY``.
     - ``tb_kgl_coinc`` delayed pairs with the original before and after the
       copy (segment ``hand delayed``), and the model self-test
       (``model-check``) with hand-computed differences
   * - 6
     - A locked snapshot waits while the ring wraps onto it, and a later
       snapshot joins samples from before and after a writer stop.
     - high
     - Replaced by R3: the ring never stops, and snapshots are copied into a
       packet buffer. A snapshot never spans a clear.
     - ``kgl_top_snapshot`` (every snapshot compared with the model per
       block, with link stalls)
   * - 7
     - A sync that loads the time base with singles in flight makes them look
       far in the future.
     - high
     - Sync only with the run bit clear and the chip idle, otherwise counted
       and ignored.
     - ``kgl_top_time`` (syncs during a run, with singles in flight, and
       idle)
   * - 8
     - A missed sample or a window change leaves the running sums wrong for
       good.
     - high
     - Clear and settle after every relock and apply.
     - ``tb_kgl_lane`` cases ``tag_errors`` and ``window_change``, checked
       bit-exact after the clear
   * - 9
     - Changing D, W or the policy at a frame mark loses or duplicates pairs.
     - high
     - Coincidence settings and coarse offsets are run-static and refused
       with ``pslverr`` during a run.
     - ``kgl_top_static`` (its refused writes leave the output identical)
   * - 10
     - A coarse offset change at a commit puts a block's new singles behind
       its old ones in the buffer.
     - medium
     - Covered by the run-static rule of 9.
     - ``kgl_top_static`` includes a coarse offset
   * - 11
     - Singles-list and snapshot drops were counted in the accounting sum as
       well as the singles themselves.
     - medium
     - Accepted means written into the buffer. Output drops are reconciled
       separately.
     - ``kgl_top_target2`` (identity per block, throttled link)
   * - 12
     - A 4-block layout is well over 40,000 cells.
     - low
     - ``make pnr`` runs unit by unit from a 4-block configuration and
       ``make synth`` times the full chip.
     - ``make synth-unit`` for every unit, ``make synth`` of the full chip
       and ``make pnr`` of every unit but ``kgl_lane``, which is not laid
       out yet
   * - R1
     - A pulse late in busy (38 of H = 40, m = 32, d = 4) does not extend
       busy, and the next pulse at 44 opens a hit whose pick still contains
       the first one's MWD response, unflagged.
     - high
     - A protection interval of ``m + d`` instants restarts at every arrival.
       An arrival inside it is a pile-up arrival, and it blocks baseline
       windows.
     - ``tb_kgl_lane`` cases ``protection`` and ``protection_reject``
       (pulses at 0, 38 and 44, flag and reject)
   * - R2
     - The delayed window took copy-of-i with original-of-j and
       copy-of-j with original-of-i, so it counted randoms twice.
     - high
     - Delayed pairs are reported only when the block of the copy is below
       the block of the original.
     - ``tb_kgl_coinc`` segment ``hand delayed`` and the model self-test
       (``model-check``), in which a pair in the wrong block order is not
       reported
   * - R3
     - A ring that stops for a locked snapshot holds about one snapshot, so
       the snapshot weights have almost no effect.
     - high
     - The ring keeps running and snapshots are copied into a 256-word packet
       buffer per block.
     - ``make target3`` (two weight sets, 1,000 snapshots per block)
   * - R4
     - The time base phase was free against the lane tags, so a block's time
       could move by one sample after each reset.
     - medium
     - An accepted sync restarts the phase as well as loading the count, and
       sync must be in a fixed relation with the channel-0 tags.
     - ``kgl_top_time`` (skewed lanes and syncs)
   * - R5
     - A run-static write just after the run bit clears changes D or an
       offset while singles are still in flight.
     - high
     - Run-static writes need the run bit clear and the chip idle.
     - ``kgl_top_static`` (its refused writes leave the output identical)
   * - R6
     - A hit with no qualified channel, or no crossing on its timing channel,
       had neither a time nor a counter.
     - high
     - Such a hit is dropped and counted in ``NO_TIME``, which is part of the
       accounting sum.
     - ``tb_kgl_lane`` case ``no_time``
   * - R7
     - A pulse whose leading edge comes about ``m`` instants after a larger
       pulse gives no arrival, because the falling edge of the first pulse's
       MWD response cancels its rising edge in ``F``. It is counted nowhere
       (about 0.5% of pulses at 500 k/s per block), so the exact identity of
       target 2 cannot hold.
     - high
     - Arrivals are detected on ``A``, the block sum of each channel's first
       deconvolution step over two instants, which has no term from the end
       of an earlier response.
     - ``tb_kgl_lane`` cases ``pairs_m_single`` and ``pairs_m_double``
       (offsets m - 4 to m + 4, ratios 1:1, 4:1 and 1:4) and
       ``kgl_top_target2``
   * - R8
     - The double-MWD response is bipolar, and its recovery from the negative
       lobe is a rising edge of ``F`` that counted as a second arrival, so
       nearly every double-MWD hit was marked as piled up.
     - high
     - Arrivals are detected on ``A``, which has no term of the second MWD,
       so the lobe cannot give an arrival and the former condition on ``Y``
       is gone.
     - ``tb_kgl_lane`` cases ``double_lobe_16_16``, ``double_lobe_8_24``
       and ``holdoff_h_double``, ``holdoff_gap_double``
   * - R9
     - A locked lane whose tag 0 is not received in time base phase 0
       (before any sync, or after one at a lane skew) took a commit from the
       instant whose channel 3 came in the start step cycle itself, one
       instant early, so drain losses, dead time and the energies after the
       apply differed from the model.
     - medium
     - The deciding channel 3 comes in cycle ``S + 3 + p``, where ``p`` is
       the phase of the lane's tag-0 cycles, before the first sync as after
       it.
     - ``kgl_top_commit_phase`` (every phase without a sync, and a
       skewed lane after one) and ``kgl_top_overload_unsynced``
   * - R10
     - With the delay line full and a copy falling due within a sample of a
       new single, the chip dropped one more single than the model, because
       the line was written as a single entered the unit and freed as a copy
       left the two-way merge, so the outcome hung on pipeline timing.
     - medium
     - A single is copied as its original leaves the two-way merge, when the
       line holds exactly the copies at or after its time, and is dropped
       only when 256 are held.
     - ``kgl_top_coinc_loss`` (copies one LSB before, at and after a new
       single, seeds 1 and 2), segment ``delay line full`` of
       ``tb_kgl_coinc``, and
       the line model in ``kgl_coinc_chk``
   * - R11
     - A lane that locked again inside a drain by the time base counted the
       drain's 32 steps as dead time instead of its instants, took the run
       bit of each step, and counted a tag error when the sample of the
       apply cycle was no valid tag 0. The model, for its part, processed
       the instant that the apply cuts.
     - medium
     - While the relocked lane stays locked, dead time counts its drain
       instants, each by its own run bit. The instant cut by the apply has
       no outcome and no dead time, and the cleared lane waits for its next
       tag 0 without a tag error.
     - ``kgl_lane_relock_run``, ``kgl_lane_relock_apply``,
       ``kgl_lane_relock_start``, ``kgl_lane_edges`` and
       ``kgl_top_relock_drain`` (seeds 1 and 2)
   * - R12
     - A second commit written inside a drain by instants lost up to four
       late drain instants of dead time when the lock was lost in that
       drain, and a busy block that lost its lock inside instant ``a +
       Heff`` counted some steps twice.
     - low
     - Every drain instant counts once, and the pending commit is taken at
       the first start in or after the apply cycle.
     - ``kgl_lane_second_commit`` and ``kgl_top_relock_drain``; the
       reconfiguration with singles in flight meets other blocks' traffic
       at an instant drawn from the seed in ``kgl_top_reconfig`` (seeds
       1 and 2)
   * - R13
     - A locked lane lost its lock after a commit reached it, and a sync
       was accepted in phase 0, 1 or 2 within the 18 cycles before the
       drain began. The lane derived the steps of those cycles from the
       phase, counted one too many, and so counted one step too few of dead
       time, or applied one step early after a busy block's hit.
     - low
     - The lane counts the steps of those cycles as they enter and leave
       its step line, whatever syncs fall among them.
     - ``kgl_lane_sync_drain`` (syncs in every phase from before the
       loss to after the drain began) and the assertion ``a_marker_ticks``
       in ``kgl_hitdet_chk``
   * - R14
     - A lane counted every overrange sample it received while locked, so
       the samples of an instant that a tag error abandoned, or that the
       clear after a drain dropped, raised ``OVERRANGE`` although the
       instant never completed.
     - low
     - Ingress keeps the overrange count of the instant in progress and
       passes it on only when channel 3 completes the instant.
     - ``kgl_lane_overrange`` (codes in completed, abandoned and dropped
       instants, unlocked and disabled) and the assertion
       ``a_overrange_per_instant`` in ``kgl_lane_chk``
   * - R15
     - A lane that lost its lock late in a drain by instants showed unlocked
       before the apply, and after a relock and a second loss showed settle
       for instants that were still drain instants. A lane cleared at the
       end of such a drain counted a tag error when the sample that met the
       clear was no valid tag 0, and a relocked lane inside an instant there
       ignored a valid tag 0 in that cycle.
     - low
     - The lane compares tag error markers with the apply in port order. The
       clear acts before the lock check of the sample it meets, so a valid
       tag 0 locks the lane and starts the settle and any other sample waits
       without a tag error, after either kind of drain.
     - ``kgl_lane_relock_lost``, ``kgl_lane_drain_lock``,
       ``kgl_lane_clear_sample`` and ``kgl_lane_clear_tag_error``
   * - R16
     - With ``STUCK_LIMIT`` 12, a tag error in slot 2 or 3 of the instant in
       which channel 1's run counter reached the limit abandoned the instant,
       yet the lane counted one in ``STUCK_EVENTS`` and showed the channel
       stuck in ``BLK_STATUS``, because every sample updated the stuck state
       as it passed.
     - low
     - Ingress holds the stuck state and the entries of channels 0 to 2
       until channel 3 completes the instant, and the first sample after a
       clear ends the stuck state of every channel.
     - ``kgl_lane_stuck_abandoned`` (a tag error in each slot of the
       instant at the limit, of the instant after an entry and of the relock
       instant) and the assertion ``a_stuck_entry_completed`` in
       ``kgl_lane_chk``
   * - R17
     - An arrival at ``a`` and a tag error in instant ``a + 1`` abandon the
       hit as a drain loss, yet ``BLK_STATUS`` showed busy for one to four
       cycles before unlocked. A hit lost in ``a + Heff`` showed idle, and
       a settle whose first idle instant was abandoned showed idle, in the
       same way. The block decides these states one instant ahead.
     - low
     - An abandoned instant has no state and is never shown. The lane holds
       the state on show while a marker is among the samples of the instant
       decided ahead, until the marker reaches the block stage. An apply
       that sends the lane no instant also clears the stuck channels.
     - ``kgl_lane_abandoned_display`` (every slot, lane skews 0 to 3) and
       ``kgl_lane_clear_stuck``
   * - R18
     - A negative ``THRESH_c`` (bit 19 set) was compared as a large positive
       threshold, so the channel never reached it, while the register is
       two's complement. A block with such a threshold went idle and made
       hits without that channel, where no instant of it can be quiet.
     - medium
     - The shaper sign-extends the threshold before the compare.
     - ``kgl_top_random`` (negative thresholds drawn on several blocks of
       seeds 1 and 2)
   * - R19
     - Blocks 0 to 3 of the singles list at weights 1 to 4, every queue
       backlogged and the link throttled, delivered 1 : 1.96 : 2.08 : 2.12.
       A visit could take up to ``4 * weight`` singles but ended when the
       8-entry queue ran dry, so no weight above 2 gave more. In the snapshot
       class a heavy block in flight let a new round start, so the other
       blocks gained a quantum with each of its packets and a block at
       weight 255 could take only about one packet in five.
     - medium
     - The singles list takes one single per visit in weighted rounds, so the
       queue depth no longer caps a share. A snapshot block in flight with
       33 beats of deficit or more holds the round open, so no deficit
       exceeds a quantum plus 32 beats.
     - ``kgl_egress_singles_sched`` (exact order against a reference of the
       rule at 4, 5, 16 and 32 blocks, weights 0 to 255), ``kgl_top_list_shares`` (singles weights 1 to 8,
       and 0, 1, 17 and 255), ``kgl_top_snapshot_weights`` (snapshot weights
       0, 1, 17 and 255),
       the proof ``kgl_egress_singles`` and the assertions
       ``a_singles_service_bound``, ``a_singles_take_work_conserving``,
       ``a_snap_deficit_bound`` and ``a_snap_round_held`` in
       ``kgl_egress_chk``
   * - C1
     - Cascade plan: with singles alternating between two chips at 8 M/s
       each, a local single waiting in the ring merge stalled the merge, so
       the local progress froze and the other chip waited on it. Every
       hand-off cost a round trip, and with a silent peer the time-out,
       taken from the frozen progress, never fired.
     - high
     - A hold FIFO between the merge and the ring merge keeps the merge and
       its progress moving, and the time-out comes from the time base.
     - ``make model``: ``kgl_cascade_exchange`` checks that every run
       drains and that a local single waits no longer than the slack.
       ``kgl_top_cascade_alternate`` (strict alternation at 8 M singles/s
       per chip, counters exact) and ``kgl_top_cascade_stall`` (a stalled
       output link and a silent peer, the other chip's own pairs as its own
       view gives them)
   * - C2
     - Cascade plan: a single that one chip drops as late makes the two
       chips decide a multiple on different singles, so under highest
       energy one single ends up in two reported pairs. A flipped ``tlast``
       joined two packets and miscounted singles.
     - high
     - Sequence numbers on every packet, exact counts of lost singles, gap
       spans per chip, and a candidate whose decision span meets a gap is
       withheld and counted in ``CASC_PAIR_LOST``.
     - ``make model``: ``kgl_cascade_exchange`` checks every reported pair
       against the whole ring and the counters after draining, under all
       three policies (cases 1 to 6 of the cascade model checking).
       ``kgl_top_cascade_errors`` (bit errors, flipped ``tlast``, cut and
       joined packets, counts exact by sequence) and
       ``kgl_top_cascade_late_multiple`` (no single in two reported pairs,
       withheld pairs bounded by ``CASC_PAIR_LOST``)
   * - C3
     - Cascade plan: a remote single passes a late test made on arrival, the
       time base steps, and a later local single leaves ahead of it, so the
       ring stream goes back.
     - medium
     - The late test is made at the receive FIFO head in the same cycle and
       against the same time-out floor as the ring merge's choice.
     - ``make model``: ``kgl_cascade_pipeline`` (case 7 of the cascade
       model checking), the proof ``kgl_cascade_late``, the unit test
       ``kgl_cascade_ring`` and ``kgl_top_cascade_slack_edge`` (stalls that
       end at the slack, ring order checked by a bound checker)
   * - C4
     - Cascade plan: at a slack of 1,023 samples a healthy chip would lose
       its own singles to a peer's stall, and at 16 samples every remote
       single would be late.
     - medium
     - ``CASC_SLACK`` is run-static, 48 to 255 samples, and the hold FIFO
       covers the largest at the rated rate plus a flooded block.
     - Budget in the interface specification, not modeled.
       ``kgl_top_cascade_stall`` runs a stall at the largest slack. The
       flooded block at 8 M singles/s with a peer stall is *planned*
   * - C5
     - Cascade plan: one chip takes a sync that the other misses, and every
       cross-chip pair of the next run is lost without a sign.
     - medium
     - A sync is taken only when both chips report idle, and every progress
       packet is checked against the local time base and a settings digest.
     - Worked through by hand in the interface specification, not modeled.
       ``kgl_top_cascade_split`` (a sync taken by one chip, a peer reset,
       other settings, equal positions) and ``kgl_top_cascade_disabled``

Points that held when worked through: the history RAM slot schedule, the
block builder's skid buffers, the link budget, two beats per single, and the
kill-all and highest-energy outcomes on doubles and triples.
