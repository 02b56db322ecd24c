Merge and coincidence units
---------------------------

The merge turns the per-block queues of the singles buffer into one stream in
(time, block) order. The cascade unit joins that stream with the other chip's
singles into the ring stream, and the coincidence unit pairs the ring stream in
a prompt and a delayed window. The merge runs one single per cycle in the
normal case. It stalls only when the cascade unit's hold FIFO is full, which
happens when the egress coincidence queues stop the coincidence unit for long.

Merge
^^^^^

Structure
~~~~~~~~~

``kgl_merge`` holds one *leaf slot* per block. A round-robin arbiter
(``kgl_rr_arb``) pops one visible head per cycle from ``kgl_admit`` into an
empty slot, and the slot then waits until its sample count is below the horizon
``ctrl_merge_horizon``. The pop goes to ``kgl_admit`` from a register, so the
arbiter is not in a path between the two units. The granted slot already
holds the single while ``kgl_admit`` still shows it as the head, so a stale
head is never requested twice. Above the slots sits a binary tree of two-way nodes
(``kgl_merge_node``), ``log2(N)`` levels deep with ``N`` rounded up to a power of
two. Every node owns a two-entry ``kgl_fifo`` and moves one single per cycle
from its children into it, the earlier one first and the left (lower) child on
equal times. The root FIFO is the output to ``kgl_cascade``.

The difficulty is a child that offers nothing. Its subtree may still produce a
single earlier than the one waiting on the other side, so every node and slot
also reports a registered *bound*, the earliest time it can still produce:

.. list-table::
   :header-rows: 1

   * - Source
     - Bound
   * - slot holding a single
     - its time, eligible or not
   * - empty slot, head visible
     - the head time
   * - empty slot, block pending without a visible head
     - blocked
   * - empty slot, nothing buffered
     - horizon x 64, because a later arrival is never late
   * - node with a single in its FIFO
     - the FIFO head time
   * - empty node
     - the earlier of its children's bounds, blocked if either is blocked

A node passes a lone single from its left child when its time is at or below
the right bound, and from its right child when it is strictly below the left
bound. A bound read one cycle late is still a lower bound, because the set of
singles a subtree can still produce only shrinks and new arrivals are never
earlier than the horizon. The node logic therefore needs no combinational path
across levels.

We chose this over a pipelined minimum of all heads whose results are thrown
away when their block was popped during the selection. There, every selection
started while a winner is in flight names the same block, so it releases one
single per ``log2(N) + 2`` cycles whatever the blocks. The refill hazard found
in the design review is handled by the blocked bound: a pending block with no
visible head stops exactly the nodes on its path until the head appears, and a
popped single sits in its slot, so it cannot be released twice.

Progress
~~~~~~~~

Everything earlier than the root bound has been released, so the merge reports
``merge_coinc_progress`` as the root bound less one, taken only when it moves
forward. With nothing buffered in the merge or in ``kgl_admit`` it reports
``horizon x 64 - 1`` directly. A horizon that jumps (a time base loaded by an
accepted sync) restarts this rule, and bounds computed before the jump are
ignored for ``log2(N) + 3`` cycles. The progress is always below the single
offered to ``kgl_cascade``, so it never covers a single that ``kgl_cascade``
has not taken.

Latency and rate
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles (16 blocks)
   * - pop to slot
     - 1
   * - grant to ``merge_admit_pop_valid``
     - 1
   * - eligible slot to ``merge_coinc_single_valid``
     - ``log2(N) + 1`` (5)
   * - release to singles-list copy
     - 1
   * - root bound to progress
     - 2, and the bound itself trails the leaves by up to ``log2(N)``

The unit testbench measures the release rate of a backlog held back by
``coinc_merge_single_ready``:

.. list-table::
   :header-rows: 1

   * - Backlog
     - 16 blocks
     - 5 blocks
   * - 128 (40) singles spread over all blocks
     - 1.02 cycles per single
     - 1.05 cycles per single
   * - 60 singles of one block, heads shown late at random
     - 2.8 cycles per single
     - 2.7 cycles per single

One block alone is limited by its slot, which is refilled every other cycle
when ``kgl_admit`` shows the next head in the cycle after it sees the pop.
That is far above the rate of any one block, whose hits are at least 24
instants (96 cycles) apart.

What the merge expects of kgl_admit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* After a pop, the block's next head is later than the popped one (asserted).
* ``admit_merge_pending`` is set from the cycle after a single is written,
  until it shows as the head.
* The late check uses the same horizon value as ``ctrl_merge_horizon`` in the
  cycle of the write. A check made earlier than the write would let a single
  slip under the bound of an empty block.

Coincidence unit
^^^^^^^^^^^^^^^^

Structure
~~~~~~~~~

``kgl_coinc`` registers its run-static settings and sends every ring single
to the prompt window and to the delay unit in the same cycle, so
``coinc_casc_single_ready`` is the AND of both input ready signals. The delay
unit (``kgl_coinc_delay``) merges the originals with their delayed copies and
feeds the delayed window. Both windows are ``kgl_coinc_window``, the delayed
one with ``DELAYED`` set, and each has its own output skid to the egress.

Both chips decide every pair of the ring, so the windows work on ring blocks.
The ring has ``2*NUM_BLOCKS`` blocks, and every per-block structure is sized
for it: the window arrays, the last entry of each block and kind for the
overflow rule, and the pair map, which ``kgl_ctrl`` hands over as a
``2N`` x ``2N`` matrix. With the cascade off every single carries its local
block, so only the first ``N`` ring blocks occur and the unit behaves as the
single chip did.

Window processor
~~~~~~~~~~~~~~~~

The window array is a circular buffer written in stream order, so no sorting
is needed when records go out. The prompt array has one entry per ring block
and the delayed array one per ring block for originals and one for copies,
rounded up to a power of two. That is 32 and 64 entries at 16 blocks, and 64
and 128 at 32 blocks. An entry holds the
single, its stream time (the delayed time for a copy), a mask of its earlier
partners, partner counts before and after it (saturating at two), and its
highest-energy partner before and after it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - input skid
     - registered ready towards the merge or the delay unit
   * - 1
     - time since the block's last entry, energy window, pair-map row (both
       bits, own block removed)
   * - 2
     - overflow rule, entry into the array, or wait while the array is full
   * - 3
     - subtraction against every entry and liveness sampled
   * - 4
     - candidate mask; earlier mask and count written to the new entry, later
       count and later best updated in every partner
   * - best search
     - ``kgl_coinc_best``, two tree levels per stage (2 stages at 16 entries,
       3 at 32 and 64, 4 at 128), writes the earlier best into the new entry
   * - close
     - once progress reaches t + ``WINDOW``, one cycle per entry
   * - evaluate
     - one candidate pair per cycle, oldest partner first, with its policy
       result and whether this chip counts it
   * - gap test 1
     - registers the pair and its earlier and later stream time
   * - gap test 2
     - one registered hit bit per gap span, then report, kill or withhold,
       and a reported pair waits here for the output skid

A pair is decided when the progress is at or above t(B) + ``WINDOW``. The
policies then only read the entries. Kill all needs both totals equal to one.
Highest energy compares the earlier and later best of each side, the earlier
one winning on equal energy, and needs each to name the other. For a delayed
pair the copy becomes A, the difference is the stream time of the original
less that of the copy, and a pair with block(A) >= block(B) is dropped without
a count. Such pairs still count as partners.

An entry is alive for twice the window after its stream time. A single whose
block and kind already has an entry within that span counts one window
overflow and takes part in nothing, and a single outside the energy window
does not enter at all. The entry is freed in array order once the progress
reaches t + 2 x ``WINDOW`` and no close is pending. Because at most one live
entry per block and kind can exist, a full array always holds a dead entry at
its tail, so a wait for space always ends.

Ownership
~~~~~~~~~

A chip owns the ring blocks of its position, ``[0, N)`` at position 0 and
``[N, 2N)`` at position 1, and the position is taken as 0 while the cascade is
off. The evaluate stage marks a pair as counted when ``A`` is owned and, in
the delayed window, the pair keeps the block order. Only a counted pair is
reported, killed or withheld. A pair of the other chip still passes through
every stage but raises no strobe. A window overflow strobes only for an owned
single. The delay line copies every single of the ring, because copies of the
other chip's singles pair with our own originals, and a drop is counted only
for an owned single.

Progress inside the window
~~~~~~~~~~~~~~~~~~~~~~~~~~

The window uses its own *issue progress*: the time of the oldest single not yet
issued into the array less one, or the input progress when nothing waits. It
is delayed by ``BEST_STAGES + 3`` cycles so that every single it covers has
updated the array. This keeps closes correct while the input is stalled and
lets the array drain towards the waiting single, which is what prevents a
deadlock between a full array and a stalled input.

Each window also reports a *decided progress* for the gap copies below. It
is the window progress of a cycle in which no close is pending or running and
the evaluate and gap test stages are empty, so every pair whose later stream
time is at or below it has left the gap test.

Delay line
~~~~~~~~~~

Every original is written into a 256-entry ``kgl_ram_1r1w`` (the wrapper maps
256 x 88 bits onto four ``fakeregfile_128x64``) in the cycle it leaves the
two-way merge below. A four-entry prefetch FIFO reads the oldest copies back
and adds ``64 x DELAY``. The merge of the two streams sends a copy ahead of a
waiting original only when its time is strictly earlier, and with no original
waiting only once the input progress has reached it. While copies are held but
none is in the prefetch yet, the merge holds, because that copy may be the
earliest. The delayed-stream progress is the earlier of the waiting original's
time less one (or the input progress) and the prefetched copy's time less one.
It is held while a copy is hidden. Each original produces two items for the
delayed window, so with the delayed window enabled the unit takes at most one
single every two cycles over time (225 M singles/s).

We copy at the merge rather than at the input because only there is the set
of held copies fixed by the times. The original has just gone ahead of the
head copy, so every copy still held is at or after its time, and the drop
decision is the same whatever the stalls and the progress did before. The
count ``held_q`` covers every copy from that decision until it leaves the
prefetch, and an original that finds 256 is not copied and is counted in
``DELAY_LINE_DROPS``.

The decision depends on ``out_ready`` and on the 54-bit compare of the head
copy with the original, so the RAM write is registered and lands one cycle
later. The copy enters ``held_q`` at once, which keeps the next decision exact
and makes the merge hold while the copy is hidden. The unread count that
starts a read steps only on the landed write, so a read never reaches an
address before its write. The write data register follows every waiting
original, which keeps the decision off its 88-bit enable.

Gaps and withheld pairs
~~~~~~~~~~~~~~~~~~~~~~~

The gap test is on while the cascade is on and the policy is kill all or
highest energy. ``kgl_coinc`` turns the gap table into spans widened by the
window, so the test of a pair is two compares of stream times. A pair meets a
span when its earlier time is at or below the span's end and its later time
at or above its start. The prompt window gets every span as
``[first - WINDOW, last + WINDOW]``. The delayed window gets those and the
same spans shifted by ``64*DELAY``, so it tests twice as many. Each 54-bit compare takes
most of a cycle, so the pair is registered in gap test 1 and the hit bits in
gap test 2. A counted pair with any hit is withheld. It raises the withheld
strobe and is neither reported nor killed, and it has already counted as a
partner, so no other decision changes.

``kgl_cascade`` forgets a gap on its ring progress, and our decisions trail
that progress by the window pipelines. We therefore keep a held copy of each
of the four table entries. The table is registered once on entry, and the
copy follows its entry while the entry keeps its start, as the time-out entry
does while it grows. When the entry goes or gets another start, the copy
freezes with the last span the entry had. Should the entry change again while
the copy is frozen, the copy becomes the span covering both, which can only
withhold more. A frozen copy is released once the decided progress has
reached its end plus ``2*WINDOW`` in the prompt window and its end plus
``64*DELAY + 2*WINDOW`` in the delayed window, which bound the later time of
any pair that can meet it.
The sums and the compare are registered, so the copy must also have stood
still for three cycles. With the unit idle no pair is left to decide, and a
frozen copy goes at once, which also clears it across a load of the time
base.

The prompt window thus sees eight spans, the four entries as ``kgl_cascade``
shows them and the four copies, and the delayed window sixteen. The spans are
registered once more when they are widened, so a gap passes two registers
between the table and the compare. A ring progress handed over with
the gap needs the window progress delay and a close before any pair it allows
reaches the gap test, which is far longer.

Backpressure and counters
~~~~~~~~~~~~~~~~~~~~~~~~~

A record waits in gap test 2 until its skid takes it, so none is ever dropped.
The close stops, the array fills, the window input stops and
``coinc_casc_single_ready`` falls. ``coinc_ctrl_events`` is registered.
``killed`` and ``withheld`` carry the number of killed and withheld candidates
in the cycle (0 to 2 each, one per window). ``window_overflow`` has one bit
for both windows, so a second overflow in the same cycle is owed and sent in a
later cycle. ``prompt`` and ``delayed`` count records taken by the egress.

Time base loads
~~~~~~~~~~~~~~~

Both units treat a jump of the time base as legal only while they are idle,
which the sync rule guarantees. The merge needs ``log2(N) + 3`` cycles after a
jump before its first release, and a window needs its progress pipeline
(under 16 cycles) to have moved before the first single arrives. The lanes
take far longer than that to deliver a single.

Verification
^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Bench or proof
     - Covers
   * - ``tb_kgl_merge`` (16 and 5 blocks)
     - every release checked against the earliest unreleased single, progress
       below every unreleased single and every new legal single, singles-list
       copy, equal times, backlog rates, wrap of the count at 2^48, resets in
       mid-traffic, random late heads and backpressure
   * - ``tb_kgl_coinc`` (16 and 5 blocks)
     - records and counters against a reference sorter in the testbench, hand
       case of a delayed pair with the original before and after the copy,
       doubles, triples and chains under all three policies, energy window and
       pair map, wrap inside a window, outputs held for 30,000 cycles while the
       delayed window fills, delay-line overflow, a full delay line meeting
       singles at the times of its oldest copies at full rate and under
       stalls, window overflow, disabled windows, resets in mid-traffic.
       For the ring: ownership by hand at both positions, two-position ring
       streams under every policy with a ring pair map, the gap rule by hand
       for a prompt and a delayed pair, fixed, late-single and growing
       time-out gaps under each policy with stalled outputs, drops and
       overflows counted only for owned singles, and the cascade off with a
       full gap table. Five blocks put the ring boundary off a power of two.
   * - ``kgl_merge_chk``, ``kgl_coinc_chk``
     - merged order and ties, release below the horizon, progress, handshakes,
       record ranges and order, delayed pairs in block order, records only
       with an owned ``A``, strobes, and against the checker's own copy
       of the delay line: copies in line order, every held copy at or after a
       copied single, drops only with 256 held
   * - ``dv/formal/kgl_merge_order.sby``
     - four blocks, bounded at 14 cycles from reset: merged order with ties,
       each block's singles released once each and in turn, pops only of
       visible heads, release below the horizon, progress below the offered
       single
   * - ``dv/formal/kgl_coinc_order.sby``
     - the prompt window at four blocks under the all-pairs policy, bounded at
       20 cycles: records in time order, no pair twice, only pairs of
       candidates that meet the window
   * - ``dv/formal/kgl_coinc_kill_all.sby``, ``kgl_coinc_highest.sby``
     - the prompt window at four blocks with four singles under kill all and
       highest energy, bounded at 20 cycles: every record an owed pair with
       its fields, no pair twice, stated order, and once idle exactly the
       owed pairs sent and every other candidate killed once
   * - ``dv/formal/kgl_coinc_delayed.sby``
     - the delayed window under all pairs at two blocks with three singles and
       their copies, fed the merged stream without the delay line, bounded at
       21 cycles: ``A`` is the copy, the time difference, block order and
       record order

The merge proof is bounded because the solver time grows steeply with depth (about 4
minutes at 14 cycles). Fourteen cycles cover several singles through the
two-level tree, including refills with late heads. The proof finds a reversed
tie rule at step 10 and a pending block that does not block its bound at step 9.

For the ring the proof harnesses instantiate the window with as many local
blocks as blocks, at position 0, with the gap test off and one empty span.
Every block is then owned and nothing is withheld, so the proofs check the
windows as before and say nothing about ownership or the gap rule, which
``tb_kgl_coinc`` and ``kgl_coinc_chk`` cover. Note that the two gap test
stages put every record two cycles later, while the depths stayed at 20 and
21 cycles.
