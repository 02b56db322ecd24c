Cascade unit
------------

``kgl_cascade`` sits between the merge and the coincidence unit. Every single
the merge releases gets its global block and goes, in the same cycle, to the
send side for the other chip and to the hold FIFO of the ring merge. The ring
merge joins the held local singles with the received remote singles into the
ring stream for ``kgl_coinc``, together with the ring progress and the gap
table. The rules are those of the cascade port specification.

::

   kgl_merge --+--> send side --> send FIFO --> packets ----------------> m_casc
               |
               +--> hold FIFO (RAM) ------------+
                                                +--> ring merge --> kgl_coinc
   s_casc --> receive side --> receive FIFO ----+         |
                    |                                     v
                    +-- lost-run and restart gaps ----> gap table --> kgl_coinc

The unit is split into ``kgl_cascade_send``, ``kgl_cascade_receive`` and
``kgl_cascade_ring``, and the top only forms the global block and collects the
events and status. The ring single (``kgl_ring_single_t``) is 88 bits: the
54-bit time, the 6-bit global block, crystal, energy and flags. It drops the
crystal position, which only the singles list needs. The merge sees the hold
FIFO's ready and nothing else, so the send side only ever gets singles that the
hold FIFO takes in the same cycle.

Send side
^^^^^^^^^

A counter gives every single released while ENABLE is set the next sequence
number, whether the single enters the send FIFO or is dropped. The send FIFO
is 16 entries of flops, each holding the number and the ring single. The full
test uses the count at the start of the cycle, so a single that arrives in the
cycle in which a packet frees a place is still dropped. The single and drop
events are registered and reach ``kgl_ctrl`` one cycle after the release.
While ENABLE is clear the counter stays at 0 and the FIFO is emptied.

Every packet is two beats. A new packet can start at a *boundary*, a cycle in
which no beat is held or the last beat is taken, so packets go back to back
and the link carries at most one single every two cycles (225 M singles/s).
The progress packet has priority at a boundary.

A 64-cycle counter runs while ENABLE is set, and at its end a progress packet
becomes due. Its contents come from a snapshot register that is loaded every
cycle. The snapshot takes ``P`` delayed by one cycle, which is the send FIFO's
write-to-head latency, and the FIFO head. With the FIFO empty it holds that
``P`` and the next number to be given. Otherwise it holds the lower of ``P``
and the head time less one unit, with the head's number. A packet that starts
in cycle ``n`` carries the snapshot of cycle ``n - 1``. That is safe because
two packet starts are at least two cycles apart, so no single leaves the FIFO
between the snapshot and the start, and a single released in cycle ``n - 1``
already has a time above the ``P`` in the snapshot. START is sent while
nothing has been numbered since ENABLE rose, and in the first two progress
packets after reset and the first one after ENABLE rises. The first progress
packet after reset waits two cycles, until the snapshot holds a real ``P``.

The check code is kept out of the packet start. At the start we register the
header beat and the 48 bits of the last beat, and send the header from that
register. During the header beat the CRC is computed over the registered
112 bits (the unrolled ``casc_crc16_packet``, a tree of XORs) and loaded with
the 48 bits into the data register for the second beat, so it has a full
cycle of its own.

Receive side
^^^^^^^^^^^^

The receive side is a pipeline of three stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - gather
     - counts beats up to ``tlast``, keeps the header beat, and at ``tlast``
       registers both beats and whether the packet had exactly two
   * - check
     - check code over the registered beats, type, header length, the three
       split tests and whether the block is a peer block, all registered
   * - sequence
     - missing count against the expected number, lost-run and restart gaps,
       ``Pr``, ``S``, SPLIT and PEER_IDLE, and the write into the receive FIFO

A packet whose last beat is taken in cycle ``n`` is in the sequence stage in
cycle ``n + 2``. Its single is at the receive FIFO head, or its progress is in
``Pr``, from cycle ``n + 3``. Singles and progress show with the same
latency, and ``Pr`` passes stage 0 of the ring merge before it is used, so a
progress packet never takes effect ahead of a single sent before it. The
error and lost events are registered once more. The lost event is 17 bits
wide, because a dropped single under SPLIT adds one to a run of up to 65,535.

The split horizon ``64*(now - 252) - 1`` is registered from the count, so it
lags by one cycle, which is a quarter of a sample against the 4-sample
margin. A restart or the rise of ENABLE forgets the expected number and
``Pr`` and sets ``S`` to ``64*(now - 256)`` from the count of that cycle.
PEER_IDLE uses an 8-bit counter of the cycles since the last good progress
packet.

The receive FIFO is 16 entries of flops. ``s_casc_tready`` comes from a flop,
so it cannot follow the FIFO count directly. We reserve a place when the
header beat of a single packet is taken and release it when that packet
reaches the sequence stage, where it is written or dropped. The ready flop is
set from the next-cycle count of stored singles plus reserved places, and it
is high only while that sum is below 16. The stored singles and the singles
in flight therefore never exceed the 16 places. With ENABLE clear the flop is
held high and every packet counts as an error.

Ring merge
^^^^^^^^^^

Hold FIFO
~~~~~~~~~

The hold FIFO is 64 x 88 bits, too large for flops, so it sits in a
``kgl_ram_1r1w`` (two ``fakeregfile_64x64`` side by side). Its head is the
RAM's read data. A single written into an empty FIFO in cycle ``n`` is read in
cycle ``n + 1`` and is at the head in cycle ``n + 2``. After a pop the next
word is read in the same cycle, so the head is refilled before stage 1 looks
again. The RAM holds 64 singles and the read register one more.
``local_ready`` is a flop set from the next-cycle count of the RAM. Because a
single reaches the head two cycles after its release, ``P`` passes two
registers before stage 1 sees it. With one register fewer the ring progress
can cover a single that is not yet at the head (case 8 of the cascade port
specification, section Model checking).

Stages
~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - ``F``, ``F`` + 1, ``U``, ``U`` + 1, the time-out flag, ``S`` and the
       delayed ``P``, all registered
   * - 1
     - action from the two heads, ring progress, late and time-out gap
       requests, all registered
   * - 2
     - offers the single to ``kgl_coinc`` until taken, or drops the late
       single in one cycle, writes the gap table, raises the events

The run-static offsets (``257 + CASC_SLACK`` samples, ``256 + CASC_SLACK``
samples and the gap margin) are registered from the settings, so ``F`` and
``F`` + 1 are each one subtract from the count. The test of ``Pr`` against
``F`` is written as ``Pr - 64*now`` plus a registered constant and reads the
sign bit. Every compare in stage 1 is one modular subtract between two
registers or FIFO heads, and the results only steer multiplexers.

Stage 1 runs only while stage 2 is empty and no gap from the receive side is
arriving or waiting. It therefore never reads a head that stage 2 is popping,
and the ring merge moves at most one single every two cycles, one cycle
more for each cycle in which ``kgl_coinc`` holds its ready low.

Ring progress
~~~~~~~~~~~~~

Stage 1 forms the lower of the local and the remote bound, and stage 2 holds
it. The output register is a running maximum. It takes the stage 2 value
only when that is later in the modular order, and for the first 15 cycles
after reset and after a restart it takes every value, because the time base
can move back there. A late head or a ``P`` that lags a released single gives
a lower bound for a while, and the register simply keeps its last value.

Gap table
~~~~~~~~~

The table is four entries of flops, each a valid bit and two 54-bit times.
At most one new gap is written per cycle, besides the end of the time-out
entry. The new gaps come from two sources:

* Stage 2 writes the time-out entry and late singles. A late single alone
  becomes the entry ``[t(R), t(R)]``.
* The receive side sends lost-run and restart gaps one cycle after its
  sequence stage. When one meets a stage 2 write it waits one cycle in a
  register. Stage 1 stays idle while such a gap arrives or waits, so the gap
  is in the table before any ring progress decided after it.

The time-out entry is tracked by index. Stage 1 registers the span ``[S, F]``
whenever it sees the time-out with ``S`` at or below ``F``. With no tracked
entry, stage 2 writes a new one and tracks it, and a late single of the same
cycle shares it as ``[t(R), F]``, which covers both because ``t(R) <= S <= F``.
While the entry is tracked, every later run moves its end up to the new ``F``.
The first stage 1 run without the time-out ends the tracking, and the entry
keeps its end. For example, when the peer stalls after a last progress ``p``
with no single behind it, ``S`` is ``p + 1`` and nothing happens until ``F``
passes ``p``. From then on
the entry is ``[p + 1, F]``, and its end climbs by 64 units every sample until
a progress packet at or above ``F`` arrives. No time-out entry is opened in
the two cycles after a clear, because the new ``S`` takes that long to reach
stage 1.

A gap that finds no free entry is merged into the newest entry, the one most
recently written into a free place, as the span covering both. The expiry
threshold is the ring progress less ``64*DELAY + 3*WINDOW``, registered from
the output register, so it only lags. An entry goes once its end is below the
threshold, except during the settling cycles. Reset, a restart, the rise of
ENABLE and ENABLE clear empty the table.

Storage
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Store
     - Form
     - Size
   * - send FIFO
     - flops
     - 16 x 104 bits (number and ring single)
   * - receive FIFO
     - flops
     - 16 x 88 bits
   * - hold FIFO
     - ``kgl_ram_1r1w``, two ``fakeregfile_64x64``
     - 64 x 88 bits, and the 88-bit read register
   * - gap table
     - flops
     - 4 x 109 bits
   * - beat registers
     - flops
     - 176 bits on the send side, 192 on the receive side

Checks
^^^^^^

.. list-table::
   :header-rows: 1

   * - Bench or checker
     - Covers
   * - ``tb_kgl_cascade_link`` (16 and 32 blocks)
     - a send side and a receive side of the other position joined by a link
       model with latency, stalls, bit flips, ``tlast`` flips and dropped
       beats, against a receive reference stepped in the receiver's timing:
       numbering, progress period and contents, check codes, send drops under
       receive backpressure, foreign blocks, SPLIT from digest, position and
       a sender ahead in time, restarts, reset of either side in mid-traffic,
       ENABLE clear on either side, and the counter balance after draining
   * - ``tb_kgl_cascade_ring`` (16 blocks)
     - the ring merge against a reference of its rules at both positions:
       random runs with losses, link stalls, a silent peer, held ready, a
       lagging or eager ``P``, a fast time base and the wrap of the count,
       and directed cases for the time-out, a late single behind a stalled
       merge, lost runs with a full table, back-to-back local singles, ``P``
       alignment, the late race, a late head, a restart, ENABLE clear and
       toggled, and reset in mid-traffic
   * - ``kgl_cascade_send_chk``, ``kgl_cascade_receive_chk``,
       ``kgl_cascade_ring_chk``
     - handshakes, FIFO bounds, the receive reservation bound, quiet ports in
       reset, drop events only on a full FIFO, ring order, ring progress
       below every single handed on and never back, pops of present heads,
       gap entries that are spans, no gaps with ENABLE clear, known outputs
   * - ``kgl_cascade_cov``
     - cover points of the three units, such as a send drop, a full receive
       FIFO, SPLIT, a late single, a merge into the newest gap entry, an
       expiry and equal times at both heads
   * - ``dv/formal/kgl_cascade_ring_order.sby``, ``kgl_cascade_late.sby``
     - the ring merge at both positions, bounded at 24 cycles: ring order,
       nothing at or below a ring progress handed over, no fall of the ring
       progress after settling, and late drops only at or below the ``F``
       the decision used
   * - two-chip bench ``tb_kgl_ring``
     - ``kgl_top_cascade_*`` tests of two chips joined by board link models
