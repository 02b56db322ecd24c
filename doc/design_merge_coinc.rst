Merge and coincidence units
---------------------------

The merge turns the per-block queues of the singles buffer into one stream in
(time, block) order, and the coincidence unit pairs that stream in a prompt and
a delayed window. Both units run one single per cycle in the normal case and
stall only on the egress coincidence queues.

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
equal times. The root FIFO is the output to ``kgl_coinc``.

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
offered to ``kgl_coinc``, so it never covers a single that ``kgl_coinc`` has
not taken.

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

``kgl_coinc`` registers its run-static settings and sends every merged single
to the prompt window and to the delay unit in the same cycle, so
``coinc_merge_single_ready`` is the AND of both input ready signals. The delay
unit (``kgl_coinc_delay``) merges the originals with their delayed copies and
feeds the delayed window. Both windows are ``kgl_coinc_window``, the delayed
one with ``DELAYED`` set, and each has its own output skid to the egress.

Window processor
~~~~~~~~~~~~~~~~

The window array is a ring written in merged order, so ring order is merged
order and no sorting is needed when records go out. The prompt ring has
``N`` entries and the delayed ring ``2N`` (rounded up to a power of two), one
per block for originals and one per block for copies. An entry holds the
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
     - overflow rule, entry into the ring, or wait while the ring is full
   * - 3
     - subtraction against every entry and liveness sampled
   * - 4
     - candidate mask; earlier mask and count written to the new entry, later
       count and later best updated in every partner
   * - best search
     - ``kgl_coinc_best``, two tree levels per stage (2 stages at 16 entries,
       3 at 32), writes the earlier best into the new entry
   * - close
     - once progress reaches t + ``WINDOW``, one cycle per entry
   * - evaluate
     - one candidate pair per cycle, oldest partner first, into the output
       skid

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
does not enter at all. The entry is freed in ring order once the progress
reaches t + 2 x ``WINDOW`` and no close is pending. Because at most one live
entry per block and kind can exist, a full ring always holds a dead entry at
its tail, so a wait for space always ends.

Progress inside the window
~~~~~~~~~~~~~~~~~~~~~~~~~~

The window uses its own *issue progress*: the time of the oldest single not yet
issued into the ring less one, or the input progress when nothing waits. It is
delayed by ``BEST_STAGES + 3`` cycles so that every single it covers has
updated the array. This keeps closes correct while the input is stalled and
lets the ring drain towards the waiting single, which is what prevents a
deadlock between a full ring and a stalled input.

Delay line
~~~~~~~~~~

Every original is written into a 256-entry ``kgl_ram_1r1w`` (the wrapper maps
256 x 99 bits onto four ``fakeregfile_128x64``) in the cycle it leaves the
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
original, which keeps the decision off its 99-bit enable.

Backpressure and counters
~~~~~~~~~~~~~~~~~~~~~~~~~

A record waits in the evaluate stage until its skid takes it, so none is ever
dropped. The close stops, the ring fills, the window input stops and
``coinc_merge_single_ready`` falls. ``coinc_ctrl_events`` is registered.
``killed`` carries the number of killed candidates in the cycle (0 to 2, one per
window). ``window_overflow`` has one bit for both windows, so a second overflow
in the same cycle is owed and sent in a later cycle. ``prompt`` and ``delayed``
count records taken by the egress.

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
   * - ``tb_kgl_coinc`` (16 blocks)
     - records and counters against a reference sorter in the testbench, hand
       case of a delayed pair with the original before and after the copy,
       doubles, triples and chains under all three policies, energy window and
       pair map, wrap inside a window, outputs held for 30,000 cycles while the
       delayed window fills, delay-line overflow, a full delay line meeting
       singles at the times of its oldest copies at full rate and under
       stalls, window overflow, disabled windows, resets in mid-traffic
   * - ``kgl_merge_chk``, ``kgl_coinc_chk``
     - merged order and ties, release below the horizon, progress, handshakes,
       record ranges and order, strobes, and against the checker's own copy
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
