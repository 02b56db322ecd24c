Egress
------

``kgl_egress`` turns coincidence records, singles-list entries, snapshots and
frame marks into packets on the AXI4-Stream output. Each source waits in its
own queue. Two block schedulers pick the next singles-list and snapshot packet
of their class, a class scheduler picks the next packet of the link, and an
issuer reads and formats that packet one beat per cycle. Decisions are made
ahead of the beats, so the next packet is chosen while the current one is
being sent and the link carries no idle beat between packets.

::

   kgl_coinc ==> prompt queue  --+
   kgl_coinc ==> delayed queue --+
   kgl_merge --> singles queues --> singles block scheduler --+--> class scheduler --> issuer --> beat buffer --> m_axis
   lanes ------> descriptors ----> snapshot block scheduler --+          ^              |
   kgl_ctrl ---> frame mark ------------------------------------------------+        RAM, lane and
                                                                                     counter reads

The unit is split into ``kgl_egress_coinc_queue`` (used twice),
``kgl_egress_singles_queue``, ``kgl_egress_singles_sched``,
``kgl_egress_snap_sched``, ``kgl_egress_class_sched``, ``kgl_egress_issue``
and the rotating search ``kgl_egress_pick``.

Queues
^^^^^^

.. list-table::
   :header-rows: 1

   * - Queue
     - Storage
     - Entries
     - When full
   * - prompt
     - ``kgl_ram_1r1w``, 136 bits a record
     - 64
     - ``egress_coinc_prompt_ready`` low
   * - delayed
     - ``kgl_ram_1r1w``, 136 bits a record
     - 64
     - ``egress_coinc_delayed_ready`` low
   * - singles list
     - one ``kgl_ram_1r1w`` of ``NUM_BLOCKS`` x 8 entries, 94 bits each
     - 8 per block
     - new single dropped, ``egress_ctrl_singles_drop`` pulsed with the block
   * - snapshot
     - the lane's packet buffer, read through the snapshot port
     - one descriptor visible per lane
     - not applicable

The coincidence RAMs hold only the fields that reach the packet (no time of
``B``, no positions), which keeps them at three ``fakeregfile_64x64`` each. A
record counts in the occupancy until the issuer has read it, and
``egress_coinc_*_ready`` is a register that is low exactly while the occupancy
is 64. Records are never dropped, so a full queue stalls ``kgl_coinc``.

The singles RAM is statically partitioned: block ``b`` owns addresses
``8b`` to ``8b + 7`` and uses them as a ring. The input is registered, and in
the following cycle the single is either written or dropped, so the drop pulse
comes two cycles after the single was offered. Singles of a block whose
``ctrl_egress_singles_enable`` bit is clear are ignored. The reserved flag
bit is written as 0 in both the singles and the coincidence records.

Every queue keeps two counts. The *occupancy* counts entries until the issuer
reads them and decides whether a new entry fits. The *unclaimed* count is
lowered when a scheduler commits to an entry, so the schedulers can look
ahead without choosing one entry twice.

Scheduling
^^^^^^^^^^

Class scheduler
~~~~~~~~~~~~~~~

The class scheduler makes at most one decision per cycle, while the issuer's
two-entry decision queue has room. In order of precedence:

#. A frame mark offered by ``kgl_ctrl`` and not yet started.
#. A coincidence queue whose occupancy is at or above ``HIGH_WATER`` and that
   has an unclaimed record. When both queues are above the mark they take
   turns.
#. The deficit round robin over prompt, delayed, singles list and snapshot,
   in that order.

Neither of the first two touches the deficits. A round-robin visit takes one
cycle to add the class quantum to the class deficit and then sends one packet
per cycle while the deficit covers the packet at the head of the class (3
beats for a coincidence, 2 for a single, 1 + words for a snapshot). The
visit ends when the rest of the deficit is below the shortest packet of the
class or the head no longer fits, and the rest is kept for the next visit. A
class that has no packet when it is visited, or that is passed over on the
way to the next class with a packet, has its deficit cleared. A quantum of 0
is taken as 1 so that no class can be starved for good.

With the reset quanta (96, 96, 64, 64) a backlogged link carries exactly
96 : 96 : 64 : 64 beats of the four classes. A quantum below the length of
its class's packets costs one extra visit per missing quantum, and the link
can then idle between packets.

Singles-list blocks
~~~~~~~~~~~~~~~~~~~

The singles block scheduler serves the blocks in cycles of rounds. Round
``r`` visits, in index order, every block whose weight is at least ``r``
(weight 0 counts as 1) and takes one single at each visit, so a backlogged
block of weight ``w`` gets ``w`` singles in every cycle of rounds. With
weights 1, 3 and 2 on blocks 0, 1 and 2 the order is 0, 1, 2, then 1, 2, then
1, and over again. Two registers hold the position:

.. list-table::
   :header-rows: 1

   * - Register
     - Holds
     - Reset
   * - ``round_q``
     - the current round ``r``
     - 1
   * - ``next_q``
     - the index of the next block to visit in this round, ``NUM_BLOCKS``
       once the round is done
     - 0

Three ``kgl_egress_pick`` searches from block 0 run side by side in every
cycle:

#. the rest of this round: blocks at or above ``next_q`` with a single
   waiting and a weight of at least ``round_q``,
#. round ``r + 1``: blocks with a single waiting and a weight above
   ``round_q``,
#. round 1: every block with a single waiting.

The first search that finds a block supplies the take, and ``round_q`` and
``next_q`` are loaded with that search's round and the block index plus one.
The last search finds any waiting block, so a single is taken in every cycle
in which the two-entry choice queue has room and some block has one waiting.
When the rest of round ``r`` has nothing to take and no waiting block has a
weight above ``r``, the next take starts round 1 at once, so a block with
nothing waiting is never visited. The chosen blocks wait in the choice queue
for the class scheduler.

Counted from any point of a cycle of rounds, another block of weight ``w`` is
visited at most ``w`` times before a waiting block's next visit. A waiting
single is therefore taken after at most the sum of the other weights in
takes. Because every visit takes one single, a block's share does not depend
on how many singles its 8-entry queue holds when it is visited.

Snapshot blocks
~~~~~~~~~~~~~~~

A lane shows only its oldest descriptor, and the descriptor is popped when
the issuer reads the last word of the packet. A block whose packet has been
chosen is therefore *in flight* until two cycles after that pop, when the
lane shows its next descriptor or none. The scheduler runs the deficit round
robin in rounds:

* A block is *eligible* when it shows a descriptor, is not in flight and its
  deficit covers ``1 + length``. Eligible blocks are served one packet at a
  time in index order, starting from the block served last, and each packet
  lowers the deficit by its length.
* A block in flight whose deficit is 33 beats or more is *holding*. It could
  still pay for the longest packet (1 + 32 words) once its next descriptor
  shows.
* A new round starts when no block is eligible, some block not in flight
  shows a descriptor, and no block is holding. Every block that is not empty
  then adds ``8 * weight`` beats to its deficit (weight 0 counts as 1).
* An empty block (no descriptor and not in flight) has its deficit cleared.

The hold keeps heavy weights exact. A block has only one packet between the
scheduler and its lane, so without the hold the other blocks would use up
their deficits and start a new round while a heavy block was between two of
its packets. The heavy block would then send about one packet per round, and
its unspent deficit would pile up. With the hold, a round starts only when
every block that is not empty has less than 33 beats left. A block that shows
a descriptor cannot cover it, so it has at most 32 beats, and a block in
flight is not holding. After the refill a deficit is therefore at most
``8 * weight + 32``, 2,072 at weight 255, which fits the 12-bit register. The
deficits need no saturation, and no block can fall a round behind, so no
block has to be served ahead of the rotation.

While a block holds the round, the blocks without deficit wait for it. In the
few cycles until the holding block shows its next descriptor, the snapshot
class can have no packet ready, and the class scheduler then serves the
other classes.

Packets and beats
^^^^^^^^^^^^^^^^^

The issuer loads the next decision in the cycle the current packet issues its
last beat. A beat is issued when the beat buffer has a credit. Credits count
every beat from issue until the sink takes it, and there are eight, which
covers the four-cycle loop from issue to the output register and back. In
the issue cycle the issuer starts the read the beat needs:

.. list-table::
   :header-rows: 1

   * - Packet
     - Beat
     - Read in the issue cycle
   * - single
     - 0
     - singles RAM (beat 1 uses the same read data)
   * - prompt, delayed
     - 0
     - queue RAM (beats 1 and 2 use the same read data)
   * - snapshot
     - 1 to words
     - ``egress_lane_snap_read`` of the block, address ``desc.address`` plus
       word index, modulo 256
   * - frame mark
     - 2 to 2 x ``NUM_BLOCKS`` + 1
     - ``egress_ctrl_frame_read``, word index = beat - 2

The next cycle formats the beat from the read data or from the registered
header fields and pushes it into the eight-entry beat buffer, which feeds the
output register. ``m_axis_tvalid``, ``m_axis_tdata`` and ``m_axis_tlast``
come straight from flops and hold while ``m_axis_tready`` is low.

The snapshot descriptor is popped (``egress_lane_snap_pop``) in the cycle of
the last word read. The lane must show the next descriptor, or drop
``lane_egress_snap_valid``, by the second cycle after the pop. While
``lane_egress_snap_valid`` stays low, the snapshot class is simply empty.

A frame mark reads its header fields (``ctrl_egress_frame_number`` and
``ctrl_egress_frame_time``) one and two cycles after it starts issuing, then
the counter words in order. ``egress_ctrl_frame_taken`` pulses one cycle after
the read of the last word, and a new mark is not started before that pulse.
``kgl_ctrl`` must keep the offered mark unchanged from
``ctrl_egress_frame_valid`` until the taken pulse.

Beat budget
^^^^^^^^^^^

At the 10 Gb/s payload rate the link takes 156.25 M beats/s, that is 25
beats in every 72 cycles. Singles take 2 beats each, so the nominal 8 M
singles/s with the singles list enabled on every block use 16 M beats/s.
Coincidences take 3 beats a record, and a frame mark takes
2 + 2 x ``NUM_BLOCKS`` beats (34 at 16 blocks) once per frame. Snapshots take
1 + words beats and get what is left. As an example, with the reset
``PRE`` + ``POST`` of 20 words a snapshot is 21 beats, so a link that carries
nothing else delivers about 7.4 M snapshots/s, less than the 8 M hits/s that
the blocks can offer with snapshots enabled on all of them. The snapshot
weights then decide each block's share.

The egress itself is never the limit. The issuer sends one beat per cycle
(450 M beats/s), and the schedulers decide one packet per cycle.

Latencies
^^^^^^^^^

Latencies are counted from the cycle in which an input is offered to the
first cycle in which its header beat is valid on ``m_axis``, with an idle
egress and ``m_axis_tready`` high.

.. list-table::
   :header-rows: 1

   * - Input
     - Cycles
   * - coincidence record accepted
     - 7
   * - single offered by the merge
     - 9
   * - snapshot descriptor shown by the lane
     - 9
   * - frame mark offered by ``kgl_ctrl``
     - 5

A coincidence record takes 7 cycles because the class round robin spends one
cycle adding the quantum, the decision queue, the issue cycle with its RAM
read, the format stage and the beat buffer each take one cycle, and the
output register one more. Singles and snapshots add two cycles for their
block scheduler and its queue.

Assertions
^^^^^^^^^^

``kgl_egress_chk`` is bound to every instance by ``kgl_egress_bind``.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - AXI4-Stream ``tvalid``, ``tdata`` and ``tlast`` held until ``tready``,
       ``tvalid`` low in reset and in the first cycle after it
     - ``a_tvalid_held``, ``a_tdata_stable``, ``a_tvalid_in_reset``,
       ``a_tvalid_first_cycle``
   * - header type and length legal, ``tlast`` exactly at the header's
       length, reserved bits 0
     - ``a_header_legal``, ``a_tlast_at_length``, ``a_*_reserved``
   * - coincidence queues in range, ready low only when full, no read of an
       empty queue, records accepted = records held + records sent
     - ``a_*_range``, ``a_*_ready_only_full``, ``a_*_no_underflow``,
       ``a_*_conserved``
   * - every enabled single is written or reported as a drop, and only a full
       queue drops
     - ``a_single_written_or_dropped``, ``a_single_drop_reported``,
       ``a_single_drop_only_full``
   * - singles queues in range, no read of an empty queue
     - ``a_singles_range``, ``a_singles_no_underflow``
   * - a single is taken in every cycle in which the choice queue has room
       and a block has an unclaimed single, and only from such a block
     - ``a_singles_take_work_conserving``, ``a_singles_take_waiting``
   * - while a block has an unclaimed single, the takes of the other blocks
       before it is taken are at most the sum of their weights (0 counts as
       1), counted from the cycle its count became nonzero, after its last
       take or after the last weight change
     - ``a_singles_service_bound``
   * - a snapshot deficit is at most 8 x weight + 32 beats (after a weight
       change the larger weight applies until the deficit is down to 32
       beats), and no round starts while a block in flight holds 33 beats or
       more
     - ``a_snap_deficit_bound``, ``a_snap_round_held``
   * - snapshot reads and pops only of a shown descriptor, one block at a
       time, pop with the last read
     - ``a_snap_read_*``, ``a_snap_pop_*``
   * - frame reads and taken only while a mark is offered
     - ``a_frame_*``
   * - the beat buffer never receives a beat while full
     - ``a_beat_buffer_room``
