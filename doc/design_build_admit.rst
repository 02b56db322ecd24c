Block builder and admission
---------------------------

``kgl_blockbuild`` turns the hits of all lanes into calibrated singles, one per
cycle, and ``kgl_admit`` decides which of them enter the shared singles buffer
and keeps each block's oldest singles ready for the merge. Neither unit ever
stalls its input. Both are fixed-latency pipelines in which every stage holds
one add, one 16 x 16 multiply or one wide compare.

Block builder
^^^^^^^^^^^^^

Intake
~~~~~~

Each lane feeds a two-entry ``kgl_skid``, and a ``kgl_rr_arb`` grants one
block per cycle into the pipeline. A lane opens at most one hit every 96
cycles (the 24-instant minimum hold-off), so a hit waits at most
``NUM_BLOCKS`` - 1 cycles for its grant and the skid register is never needed
at legal rates. A hit that meets a full skid buffer would be lost, and the
bound checker flags it.

Pipeline
~~~~~~~~

Stage ``sN`` below names the registers written at the end of that stage. The
hit's block, time, flags and ``BYPASS`` bit travel alongside in a delay line.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s1
     - granted hit, block settings selected by the grant
   * - s2
     - four pair sums (E0 + E1, E2 + E3, E1 + E3, E0 + E2), time plus coarse offset
   * - s3
     - ``S``, ``Nx`` and ``Ny``
   * - s4
     - ``S <= 0`` flag, leading one ``p``
   * - s5
     - ``M``, ``Nx`` and ``Ny`` shifted by ``(v << 15) >> p``
   * - s6
     - seed ``r0`` from the 128-entry table, numerators clamped to 17 bits
   * - s7
     - ``M * r0``
   * - s8
     - ``e >> 15`` with ``e = 2^32 - M * r0``
   * - s9
     - ``r0`` times the low 16 bits of ``e >> 15``
   * - s10
     - ``r1``, adding ``r0`` when bit 16 of ``e >> 15`` is set, saturated
   * - s11
     - low 16 bits of ``Nx'`` and ``Ny'`` times ``r1``
   * - s12
     - sign weight ``-2^16 * r1`` for negative numerators, product bits 32:26 kept
   * - s13
     - ``X`` and ``Y``, position RAM read issued
   * - s14
     - position word arrives
   * - s15
     - crystal byte (or the bypass crystal), calibration RAM read issued
   * - s16
     - calibration word arrives
   * - s17
     - gain, fine offset and enable (unit gain, zero and enabled under bypass)
   * - s18
     - ``S`` times gain as two 16 x 16 products, time plus fine offset
   * - s19
     - low product plus the rounding constant ``2^(13 + ES)``
   * - s20
     - high product added in
   * - s21
     - shift by ``14 + ES`` and saturation at 65535

The shift in s5 covers both directions of the normalisation, because
``(v << 15) >> p`` equals ``v << (15 - p)`` for ``p < 15`` and the arithmetic
``v >>> (p - 15)`` otherwise. The seed table is built by a constant function
from the formula of the specification, so there is no generated file.

Every sign extension in the builder (channel energies, pair sums, numerators,
coarse and fine offsets) is written as a replication of the sign bit rather
than as a size cast of ``$signed()``. Verilator 5.052 zero-extends such a cast
on an element of ``kgl_hit_t.energy`` once ``$bits(kgl_hit_t)`` appears in the
design, which turned every hit with a negative channel into an invalid sum.

A hit with ``S <= 0`` or a disabled crystal still runs to s21 and leaves as
a drop event on ``build_ctrl_event`` instead of a single. Each hit therefore
produces exactly one record in one cycle, and the order of records within a
block is the order of its hits. A hit with ``S <= 0`` reads no table.

Latency and throughput
~~~~~~~~~~~~~~~~~~~~~~

A hit that is granted at once leaves 22 cycles after its lane valid (one cycle
in the skid buffer, 21 stages). Round-robin wait adds up to ``NUM_BLOCKS`` - 1
cycles, so the worst case is 53 cycles at 32 blocks, about 13 sample instants.
The pipeline takes one hit per cycle.

Tables
~~~~~~

Every block has its own position RAM and calibration RAM, both
``kgl_ram_1rw`` with no write mask. Position entry ``64*Y + X`` sits in word
``4*Y + X/16``, byte ``X % 16`` (bits ``8*(X % 16) + 7`` to ``8*(X % 16)``).
In other words the word address is bits 11:4 of the table index and the byte
is bits 3:0. The calibration word of crystal ``c`` is word ``c``, with the
25-bit entry in the low bits and zeros above.

The table port takes one request at a time. ``ctrl_build_table_valid`` is a
one-cycle start, in which the request is latched, and
``build_ctrl_table_done`` is a one-cycle pulse with the read data on
``build_ctrl_table_data``. The request holds from the start until done, and
the APB slave sends no start while a request is under way. The block builder
takes a start only when all its access states are clear, so a start that
comes while it is busy is ignored. An access uses the
RAM only in a cycle in which no lookup of the same block needs it, so lookups
always go first.

.. list-table::
   :header-rows: 1

   * - Access
     - RAM cycles
     - Done after valid, without waits
   * - position read
     - one read
     - 3 cycles
   * - position write
     - read, then write of the merged word
     - 4 cycles
   * - calibration read
     - one read
     - 3 cycles
   * - calibration write
     - one write
     - 2 cycles

The RAMs keep their contents through reset, so a write is decided a cycle
ahead and its enable comes straight from a flop with reset
(``position_write_q`` and ``calibration_write_q``, one per block), with the
address and data taken from the latched request and the captured word, which
have no reset. In a write cycle the RAM address is the request's, whatever
the lookup flags say. The access states (issue, capture, write, done) are
one flop each with none set for idle, and every action is decoded from one
of them, so a reset that reaches some of them leaves the state it was or
idle and never another one. An access starts only on the one-cycle start and only when idle, so a
block builder whose state the reset has cleared does not take the same
request again, and one that is busy does not replace its request with a
start that a reset-cleared APB slave sends. Over the two clock edges that
``make elab`` checks, an asserting reset can then let a write complete as
addressed, a cycle or more early if it clears a lookup that the write waits
for, or drop it, but never start another one or change its data.
The write goes ahead only if no lookup of the block can use the RAM in the next
cycle. For the calibration RAM we know that from s14. For the position RAM we
take every hit of the block at s12 with ``BYPASS`` clear as a lookup, because
the sum check that can cancel the read is only known at s13.

A lookup can slip in between the read and the write of a position write. It
then sees the old entry, which the specification allows. Each hit holds a RAM
for one cycle, so an access waits at most a few cycles. Requests for the walk
table or for a block at or above ``NUM_BLOCKS`` complete at once with data 0
and touch nothing.

Status
~~~~~~

A per-block counter goes up with each lane hit and down when the hit leaves
s21. ``build_ctrl_block_empty[b]`` is high while that counter is 0 and no hit
of block ``b`` arrives in the cycle, and ``build_ctrl_idle`` is the AND over
all blocks.

Admission
^^^^^^^^^

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s1
     - single, block's token settings, previous sample count of the block
   * - s2
     - ``t - t'``, 48 bits
   * - s3
     - elapsed, 0 for the first single after a clear, saturated at 2^20 - 1
   * - s4
     - ``R`` times the low 16 and the high 4 bits of elapsed
   * - s5
     - refill ``R * elapsed``
   * - s6
     - refill limited to 2^24 and three addends, bucket level fetched
   * - s7
     - bucket decision and level update, horizon difference
   * - decision
     - late rule, buffer space, write, event

Events leave one cycle after the decision, 8 cycles after the single arrives,
and a written single is visible as its block's head in that same cycle. One
single per cycle is taken from any mix of blocks, including one block in
consecutive cycles.

Token bucket
~~~~~~~~~~~~

The bucket update has to finish in one cycle so that two singles of one block
can follow each other directly. We avoid a compare after the add by forming
three sums of the current level in parallel, against addends prepared in s6::

   plain = level + refill
   token = level + refill - 2^16
   cap   = level + refill - D * 2^16

If ``cap`` is not negative the bucket is full, the single takes a token and
the level becomes ``(D - 1) * 2^16``. Otherwise a non-negative ``token`` admits
and becomes the level, and a negative one refuses the single and leaves
``plain``. A refill of 2^24 or more fills any bucket, so the sums stay within
26 bits. The level of the single one stage ahead is forwarded when both
singles belong to the same block. A full flag set at reset and by
``ctrl_admit_block_clear`` stands for the level ``D * 2^16``, so the depth is
read when the bucket is used and not when it is cleared.
A clear acts on the singles of its block that enter s1 from the clear cycle
on. One that is in s1 to s6 at the clear would see part of it, so the control
unit sends a clear, after an apply or a relock, only once every earlier single
of the block has passed s6 (see the control unit's design, Registers and
reconfiguration).

Late rule
~~~~~~~~~

A single is late when its sample count is below ``ctrl_admit_horizon`` in the
decision cycle, which is also the cycle before it becomes visible to the
merge. The difference to the horizon is taken in s7 against the horizon of
that cycle, and the decision uses it directly or, when the horizon has stepped
by one since, takes an equal count as late as well. While any single is in
flight the horizon steps by at most one per cycle, which holds because a sync
is accepted only when the chip is idle. The checker asserts it.

Singles buffer
~~~~~~~~~~~~~~

The singles are stored in a ``kgl_ram_1r1w`` of ``MERGE_DEPTH`` words of the
99-bit ``kgl_single_t``. Each block's entries form a linked list through a
link array of ``MERGE_DEPTH`` pointers, and the first two singles of every
block are also held in a head and a second register.

* A single that becomes a block's first or second is written into the head or
  second register directly, as well as into the RAM.
* A later single is appended to the block's list in the link array.
* A pop moves the second into the head and reads the next list entry from the
  RAM into the second. That read lands one cycle later. A second pop of the
  same block in that cycle takes the read data straight into the head.

The head of a non-empty block is therefore valid in every cycle, and
``admit_merge_pending`` (entries without a visible head) stays low. It is kept
as a port and the checker asserts its definition.

Entries that were never used are handed out in index order by a counter, so
nothing depends on RAM or link contents after reset. Popped entries are
linked into a free list through the same link array and are used once the
counter has passed ``MERGE_DEPTH``. In one cycle the link array takes two reads
(the popped block's next entry and the free list's next entry) and two writes
(an append and a pop).

Space follows the rules of the specification, and it is counted in charges
rather than in entries. A single holds a charge of its block from its write
until the merge releases it to ``kgl_coinc``. The merge pops a head into its
leaf slot long before that, and with ``kgl_coinc`` stalled a popped single can
wait in the slot and in the two-entry FIFOs of the nodes on its path (up to
9 singles of one block at 16 blocks). Those singles keep their charges. The
release comes back on the merge's singles-list copy
(``merge_egress_single_valid`` and the block of ``merge_egress_single``), which
is registered, so a single released in cycle ``c`` returns its charge to
decisions from cycle ``c + 2`` on.

.. list-table::
   :header-rows: 1

   * - Count
     - Up
     - Down
     - Used for
   * - charges per block
     - write
     - release
     - ``RESERVED`` and ``CAP``
   * - charges beyond the reservation, per block
     - write at or above ``RESERVED``
     - release while above 0
     - its total ``shared``
   * - charged total
     - write
     - release
     - a free entry
   * - entries per block (occupancy)
     - write
     - pop
     - head, second and list
   * - occupied entries
     - write
     - pop
     - ``buffer_admit_empty``

A single is written when the charged total is below ``MERGE_DEPTH`` and its
block's charges are below ``RESERVED``, or below ``CAP`` while ``shared`` is
below the pool. Entries are returned to the free list at the pop, and a block
never holds more entries than charges, so a write always finds a free entry.
With fixed reservations ``shared`` is exactly the number of charges held
beyond the reservations. We do not move charges when an apply changes a
reservation, because that would need a sum over all blocks in one cycle. The
specification states the resulting window instead. The pool, ``MERGE_DEPTH``
minus the sum of reservations (0 when the sum is larger), is summed over two
registered stages, so it follows a reservation change two cycles late. The
decision uses the counts at the start of the cycle.

For example, block 10 with ``RESERVED`` 1 and ``CAP`` 5 and the merge stalled
writes 5 singles, whether they sit in its queue or in the merge. A count
that fell at the pop would let it write 10, because 5 of them can wait in
its leaf slot and in node FIFOs.

Events
~~~~~~

Every single gives one event, checked in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Event
   * - no token
     - ``SINGLE_ADMISSION_DROP``
   * - below the horizon
     - ``SINGLE_LATE``
   * - no space
     - ``SINGLE_BUFFER_FULL``
   * - otherwise
     - ``SINGLE_ACCEPTED``

Every single, late or not, updates its block's bucket, so the bucket depends
only on the singles' times. ``admit_ctrl_idle`` is high when no single is in
the pipeline and the buffer is empty.

RAMs
^^^^

.. list-table::
   :header-rows: 1

   * - Memory
     - Per
     - Size
     - Implementation
   * - position table
     - block
     - 256 x 128, 1RW
     - ``fakeram_256x128``
   * - calibration table
     - block
     - 256 x 32, 1RW
     - ``fakeram7_256x32``
   * - singles buffer
     - chip
     - ``MERGE_DEPTH`` x 99, 1R1W
     - two ``fakeregfile_64x64`` at 64, two ``fakeregfile_128x64`` at 128,
       eight at 512
   * - link array
     - chip
     - ``MERGE_DEPTH`` x log2(``MERGE_DEPTH``)
     - flops, 896 bits at 128 and 4,608 at 512

The link array is built from flops at every depth, even above 4,096 bits at
512, because it needs two reads and two writes in one cycle with the read
data in the same cycle.

Checkers
^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Checker
     - Property
   * - ``kgl_blockbuild_chk``
     - no hit arrives at a full skid buffer
   * -
     - at most one single or drop event per cycle, and drops are only invalid
       energy or disabled crystal
   * -
     - the singles of each block leave in strictly increasing time, with the
       history restarted at an accepted sync, which can load an earlier count
       (the checker is bound in ``kgl_top``, where it sees the time base)
   * - ``kgl_admit_chk``
     - free entries plus occupied entries equal ``MERGE_DEPTH``, and the block
       occupancies add up to the occupied count
   * -
     - the block charges add up to the charged total, which stays within
       ``MERGE_DEPTH``, and no block holds more entries than charges
   * -
     - no entry is released while free or taken while held
   * -
     - a write happens only below the block's reservation or cap in charges,
       and a block below its reservation is never refused while the
       reservations are legal, except from a reservation change until the
       buffer holds no charge
   * -
     - a non-empty block always shows a head, an empty one never, and the head
       is earlier than the second
   * -
     - a pop names a block with a head
   * -
     - one event for every single, 8 cycles after it
   * -
     - the horizon steps by at most one per cycle while singles are in flight
