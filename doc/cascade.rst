Cascade port
============

The cascade port is specified here ahead of its RTL, and the current build has
no cascade port.

Two chips on one ring controller board form one ring of ``2*NUM_BLOCKS``
detector blocks. Each chip sends every single its merge releases to the other
chip and receives the other chip's singles. A two-way *ring merge* puts the
local and the remote singles into one stream in ring order, and the
coincidence unit runs on that stream. Both chips therefore see every pair of
the ring, and each reports only the pairs whose single ``A`` is its own, so the
two output links together carry every qualifying pair once.

The port needs no new clock. Both chips take the board's reference clock and
the scanner sync, and their time bases agree once both have taken the same
sync. Everything below runs on ``clk``, and times follow the interface
specification (section Time): 54 bits in 1/64 sample, compared on their
difference modulo 2^54. A *unit* below is one LSB of such a time.

::

                     +------ send FIFO ------> m_casc (to the other chip)
                     |
   merge --release---+
                     |
                     +------ hold FIFO ----+
                                           +--> ring merge --> kgl_coinc
   s_casc (from the other chip) -- receive FIFO --+

The ring position (0 or 1) of a chip places its blocks in the ring. The
global block of local block ``b`` is ``position*NUM_BLOCKS + b``, and ring
order is (time, global block). On equal times the singles of position 0
therefore come first.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``m_casc_tdata``
     - out
     - 64
     - packet beats to the other chip
   * - ``m_casc_tvalid``, ``m_casc_tlast``
     - out
     - 1 each
     - beat valid, last beat of a packet
   * - ``m_casc_tready``
     - in
     - 1
     - the other chip takes the beat
   * - ``s_casc_tdata``
     - in
     - 64
     - packet beats from the other chip
   * - ``s_casc_tvalid``, ``s_casc_tlast``
     - in
     - 1 each
     - beat valid, last beat of a packet
   * - ``s_casc_tready``
     - out
     - 1
     - low while the receive FIFO is full

Both are AXI4-Stream on ``clk``. The serializer and deserializer between the
chips are testbench models. The board link carries the beats in order. It may
delay or stall them and corrupt bits, but it never reorders or duplicates a
beat. While reset is asserted ``m_casc_tvalid`` and ``s_casc_tready`` are low.

Registers
---------

The cascade registers sit in the global map.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Kind
     - Reset
     - Fields
   * - 0x200
     - CASC_CTRL
     - RS
     - 0
     - 0 ENABLE, 1 POSITION
   * - 0x204
     - CASC_SLACK
     - RS
     - 64
     - 7:0 ``CASC_SLACK``, samples, 48 to 255
   * - 0x208
     - CASC_STATUS
     - RO
     - 0
     - 0 SPLIT, 1 PEER_IDLE, 2 TIMEOUT
   * - 0x210
     - CASC_TX_SINGLES
     - RO
     - 0
     - singles handed to the send side, each with a sequence number
   * - 0x214
     - CASC_TX_DROP
     - RO
     - 0
     - of those, singles not sent because the send FIFO was full
   * - 0x218
     - CASC_RX_SINGLES
     - RO
     - 0
     - remote singles taken into the ring stream
   * - 0x21C
     - CASC_RX_LATE
     - RO
     - 0
     - remote singles dropped by the late test
   * - 0x220
     - CASC_RX_LOST
     - RO
     - 0
     - remote singles missing from the sequence numbers, and good remote
       singles dropped while SPLIT is set
   * - 0x224
     - CASC_RX_ERROR
     - RO
     - 0
     - packets dropped for their check code, type or length
   * - 0x228
     - CASC_PAIR_LOST
     - RO
     - 0
     - own candidates withheld by the gap rule
   * - 0x400 + 8i, 0x404 + 8i
     - CASC_PAIR_MAP_i
     - RS
     - all ones
     - ring block ``i``; bit ``j`` of the first word allows ring blocks ``i``
       and ``j``, bit ``j`` of the second allows ``i`` and ``32 + j``

A write of ``CASC_SLACK`` outside 48 to 255 completes with ``pslverr`` and
changes nothing. ``CASC_PAIR_MAP_i`` exists for ``i`` below
``2*NUM_BLOCKS``, and while ENABLE is set it replaces ``PAIR_MAP_i``. Every
counter is 32 bits and wraps, like the other counters. SPLIT and PEER_IDLE are
described under Split time bases, and TIMEOUT is set while the used remote
progress comes from the time-out.

Packet formats
--------------

Every packet starts with a header beat whose bits 63:60 hold the type and bits
59:56 the length in beats, header included. ``tlast`` marks the last beat.
Reserved bits are 0. Bits 55:40 of the header hold the 16-bit sequence
number, and bits 63:48 of the last beat hold the check code.

Single (type 1, 2 beats):

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 55:40
     - sequence number of this single
   * - 0
     - 39:34
     - global block
   * - 0
     - 33:26
     - crystal
   * - 0
     - 25:22
     - flags, as in the single packet of the egress
   * - 0
     - 21:6
     - energy
   * - 0
     - 5:0
     - time, bits 53:48
   * - 1
     - 63:48
     - check code
   * - 1
     - 47:0
     - time, bits 47:0

Progress (type 2, 2 beats):

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 55:40
     - sequence number the next single in the stream will carry
   * - 0
     - 39:24
     - settings digest
   * - 0
     - 23
     - IDLE, the sender's ``STATUS.IDLE`` with ``CTRL.RUN`` clear
   * - 0
     - 22
     - the sender's ring position
   * - 0
     - 21
     - START, set while the sender has numbered no single since its
       ENABLE was set or its reset
   * - 0
     - 5:0
     - progress, bits 53:48
   * - 1
     - 63:48
     - check code
   * - 1
     - 47:0
     - progress, bits 47:0

The check code is the CRC-16 with polynomial 0x1021 and initial value 0xFFFF
over the other 112 bits of the packet, taken from bit 63 of the header down to
bit 0 of the last beat and skipping the check field. The settings digest is
the same CRC over the 32-bit values of ``COINC_WINDOW``, ``COINC_DELAY``,
``COINC_POLICY``, ``ENERGY_WINDOW``, ``ENERGY_SHIFT``, ``CASC_SLACK``,
``SYNC_VALUE_LO``, ``SYNC_VALUE_HI`` and the ``CASC_PAIR_MAP_i`` words, in
address order, bit 31 first.

Send side
---------

Every single the merge releases takes the next sequence number, counts one in
``CASC_TX_SINGLES`` and is offered to the send FIFO (16 singles). A single that
finds the send FIFO full is not sent and counts one in ``CASC_TX_DROP``, but
its number is used all the same. The receiver then sees the gap in the numbers
and treats the dropped single like one lost on the link. Numbers start at 0
when ENABLE is set and wrap at 2^16. The merge never waits for the send side.

A progress packet goes out every 64 cycles, at the first packet boundary after
the period ends, so it can pass singles that wait in the send FIFO. Its
progress is the merge progress ``P`` when the send FIFO is empty, and otherwise
the lower of ``P`` and the time of the send FIFO head less one unit. Its
sequence number is that of the send FIFO head, or the next number to be given
when the FIFO is empty. Every single that follows a progress packet in the
stream is therefore later than its progress, and the progress never decreases.

Receive side
------------

The receiver counts the beats up to ``tlast``. A packet with a bad check code,
a type other than 1 or 2, or a length that does not match its type is dropped
and counts one in ``CASC_RX_ERROR``. A flipped ``tlast`` joins two packets or
cuts one, and the length check catches both.

For every good packet the receiver compares its sequence number ``s`` with the
expected number ``E``. The difference ``(s - E) mod 2^16`` singles are missing,
they count in ``CASC_RX_LOST``, and a gap is opened for them (see Gaps). Then
``E`` becomes ``s + 1`` after a single and ``s`` after a progress packet. The
count is exact while fewer than 65,536 singles go missing in a row. After
ENABLE is set the first good packet sets ``E`` without a count. A good
progress packet with START set also sets ``E`` without a count and opens a
gap, because the sender has restarted.

A good single enters the receive FIFO (16 singles), and ``s_casc_tready`` is
low while the FIFO is full. A good progress packet sets the *remote progress*
``Pr`` to its progress when it arrives, even with singles still waiting in the
receive FIFO. Those singles may lie at or below ``Pr``. That is harmless,
because the ring merge uses ``Pr`` only while the receive FIFO is empty and the
late test never compares with it (below).

The receiver also keeps the *stream bound* ``S``: the later of the time of the
last good single and the last ``Pr`` plus one unit. Every remote single still
to come is at or after ``S``.

Ring merge
----------

The hold FIFO (64 singles) takes every released single, so the merge keeps
releasing while local singles wait for the other chip. It covers the largest
``CASC_SLACK`` at 8 M singles/s per chip plus one block at its hold-off limit.
When it is full it stalls the merge, which only delays.

The time-out is taken from the time base. With ``now`` the time base count, the
*floor* is ``F = 64*(now - 256 - CASC_SLACK) - 1``, the time just below sample
``now - 256 - CASC_SLACK``, and the *used remote progress* is ``U``, the later
of ``Pr`` and ``F``. A silent or stalled peer therefore delays local singles by
at most ``CASC_SLACK`` samples.

The ring merge picks one action from the head ``L`` of the hold FIFO and the
head ``R`` of the receive FIFO:

#. When ``R`` is at or below ``F``, it is late. It is dropped and counts one in
   ``CASC_RX_LATE``.
#. Otherwise, when both heads are present, the earlier in ring order goes.
#. When only ``L`` is present, it goes once ``U`` has reached ``t(L)`` at
   position 1, or ``t(L)`` less one unit at position 0.
#. When only ``R`` is present, it goes once ``P`` has reached ``t(R)`` at
   position 0, or ``t(R)`` less one unit at position 1.

The late test compares with ``F`` alone, not with ``U``. A progress packet
that arrived behind ``R`` must not make ``R`` late, and a remote single is late
only because of the time-out.

The ring progress handed to the coincidence unit is the lower of two bounds.
The local bound is ``t(L)`` less one unit while the hold FIFO holds a single,
and ``P`` otherwise. The remote bound is ``t(R)`` less one unit while the
receive FIFO holds a single that is not late, and ``U`` otherwise. The ring
stream into the coincidence unit never decreases in (time, global block), and
no single enters it at or below a ring progress already handed over.

The ring merge is a pipeline of three stages, with no bypass:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work in cycle ``n``
   * - 0
     - registers ``F`` and ``U`` from the time base count and ``Pr`` of cycle
       ``n``
   * - 1
     - reads both heads and ``P`` of cycle ``n`` and the stage 0 registers,
       and registers the action and the ring progress
   * - 2
     - pops the FIFO or drops the late single, hands the single and the ring
       progress to the coincidence unit, and writes the gaps that stage 1
       used into the gap table

Stage 1 is idle in every cycle in which stage 2 acts, because the head it
would read is being popped. The ring merge thus moves at most one single every
two cycles, far above the ring's 16 M singles/s. ``P`` as stage 1 sees it must
cover only local singles that are already at the hold FIFO head or taken, so
``P`` is delayed by the hold FIFO's write-to-head latency. The same holds for
``Pr`` and the receive FIFO, which the two-beat packets give by themselves.

With ENABLE clear the unit passes the local singles and ``P`` through, sends
nothing, keeps ``s_casc_tready`` high and drops every packet it receives,
counting it in ``CASC_RX_ERROR``.

Gaps and withheld pairs
-----------------------

A chip's view of the remote stream can lack singles that the other chip has.
Under kill all and highest energy, a missing single can change how a multiple
is decided, so the two chips could report pairs that no single chip would.
Each chip therefore keeps *gaps*, spans of time in which its view of the remote
stream may be incomplete:

* Lost run: a packet that shows missing numbers opens ``[S, H]``, where ``H``
  is the time of the single in that packet, or for a progress packet the top
  of the local horizon with the split margin, ``64*(now - 256 + 4) - 1``. We
  do not end it at that packet's progress, because the progress can lag the
  singles sent before it by a few cycles, and by one unit on equal times.
* Time-out: while ``F`` is above ``Pr`` the span ``[S, F]`` is a gap, and it
  grows with ``F``.
* Late single: its own time. A single can wait in the receive FIFO behind a
  stalled ring merge until ``F`` passes it, after ``Pr`` already covered it,
  so its time need not lie in a time-out span.
* Restart: a progress packet with START opens ``[S, H]`` as for a lost run.

Under kill all and highest energy, an own candidate ``(A, B)`` whose decision
span ``[t(A) - WINDOW, t(B) + WINDOW]`` meets a gap when it is decided is
withheld. It is neither reported nor counted as killed, and it counts one in
``CASC_PAIR_LOST``. Under all pairs a missing single only loses its own pairs,
and gaps are ignored. In the delayed window a copy sits at ``t + 64*DELAY``,
so a delayed candidate is withheld when its decision span meets a gap or a
gap shifted by ``64*DELAY``. Every pair a chip reports is then one that a
single chip seeing the whole ring would also report.

A gap can be forgotten once the ring progress has passed its end plus
``64*DELAY + 3*WINDOW``, since every candidate whose span can meet it has been
decided by then. The gap table has four entries. A new gap that finds it full
is merged into the newest entry as the span covering both, which can only
withhold more.

Note that a silent or stalled peer makes a time-out gap of everything after
``S``. Under kill all and highest energy the chip then withholds every own
candidate until the peer's progress returns, including pairs of its own blocks,
because a remote single could have been in any of their spans. Under all pairs
the chip's own pairs are exactly those of a run without the stall. A chip run
alone should have ENABLE clear.

Ownership and counters
----------------------

Every pair is decided on both chips, and only the chip that owns ``A`` reports
it and counts it in ``PROMPTS``, ``DELAYED``, ``KILLED_MULTIPLES`` or
``CASC_PAIR_LOST``. ``A`` is the first in ring order for a prompt record and
the single whose copy was delayed for a delayed record. ``WINDOW_OVERFLOWS``
and ``DELAY_LINE_DROPS`` of a single count on the chip that owns the single.
With the cascade enabled the window arrays hold one entry per ring block and
stream, and the block-order rule of the delayed window uses global blocks.

Once both chips have drained, the counters balance for each direction:

::

   CASC_TX_SINGLES (sender) = CASC_RX_SINGLES + CASC_RX_LATE + CASC_RX_LOST (receiver)

``CASC_TX_DROP`` of the sender is part of ``CASC_RX_LOST`` of the receiver. The
balance holds from the later of the two chips' last reset or ENABLE, while
fewer than 65,536 singles go missing in a row.

With the port built, prompt and delayed records carry global blocks in six
bits: beat 0 holds the block of ``A`` in bits 51:46, the block of ``B`` in bits
45:40 and the time difference in bits 39:24. The other fields keep their
places.

Split time bases
----------------

Each chip checks every good progress packet. SPLIT is set when its progress is
above the top of the local horizon plus a margin of 4 samples,
``64*(now - 256 + 4) - 1``, when its digest differs from the local digest, or
when its ring position equals the local one. The next good progress packet
that passes all three checks clears SPLIT. While SPLIT is set, ``Pr`` is not
updated and every good single is dropped and counts in ``CASC_RX_LOST``. Its
number is still taken, and since ``Pr`` stands still the time-out gap covers
the remote stream.

Only a peer ahead in time can be told from a stalled one, because a stalled
peer also sends old progress. A chip whose time base is ahead of the other
therefore sees it as stalled, takes nothing but late singles from it and
counts them in ``CASC_RX_LATE``, while the other chip sets SPLIT. A peer reset
shows as silence and then as a restart.

With ENABLE set, a sync is accepted only when ``CTRL.RUN`` is clear,
``STATUS.IDLE`` is set and ``CASC_STATUS.PEER_IDLE`` is set. PEER_IDLE is the
IDLE bit of the last good progress packet, and it clears when no good progress
packet has arrived for 256 cycles. A chip that becomes idle less than a
progress period plus the link latency before the sync can be seen idle by
itself and not yet by the other chip, so only one of them takes the sync, and
the check above then sets SPLIT on the chip left behind. Software avoids this
by clearing ``CTRL.RUN`` on both chips and waiting until both show
``STATUS.IDLE`` and PEER_IDLE before it asks for a sync.

Model checking
--------------

Two Murphi models in ``dv/protocol/`` check the exchange ahead of the RTL, and
``make model`` runs them with rumur (outside CI). Both are kept at the smallest
size at which singles of the two chips collide, with times a few samples
before the wrap of the count and a sequence number that wraps after the first
single. Time in the models is counted in samples, and a window of one sample
stands for ``WINDOW``.

``kgl_cascade_exchange.m`` models two chips of one block each, with two singles
per chip at times chosen from three consecutive samples, under each policy and
eight energy patterns. It has the merge with the horizon, send, hold and
receive FIFOs of one entry, a link of two packets in each direction, sequence
numbers, progress packets, the time-out, gaps, decisions on each chip's own
view and ownership. The link delivers a packet at the next time base step and a
chip sends one progress packet per step, so the slack of 3 samples lies above
the link latency plus the progress period, as it must. In one run the link can
lose one packet (a drop or a corruption) before the last step, and one stall,
starting at a time base step and ending at any moment, can hold a link or a
chip's output link. It checks that the ring stream never decreases, that no
single enters it after its window closed, that the ring progress never
decreases, that no single is delivered twice or both delivered and late, that a
late single lies behind the time-out, that an unexpected sequence number,
progress or single is an error, that every reported pair is one the whole ring
reports, that a local single waits no longer than the slack, and that every run
drains. After draining, every sent single is received, late or lost on the
other chip exactly once in the counters, and every pair the whole ring reports
is reported by its owner, withheld, or missing a single that was counted. The
model leaves out the delayed window and the delay line, window overflows, the
energy window and the pair map, split time bases, the sync rule, resets and
ENABLE, the check code (a bad packet is a lost one), the gap table's size and
expiry (it keeps every gap exactly), and fractions of a sample. Pairs form
between any two singles, including two of one chip, so multiples arise with one
block per chip.

``kgl_cascade_pipeline.m`` models the ring merge of one chip cycle by cycle:
stages 0 to 2 as specified, hold and receive FIFOs of two singles with one
cycle from write to head, a remote stream of two singles and progress packets
no closer than two cycles, two local singles released below the horizon, and a
time base that may step in any cycle. It checks the order of the ring stream,
the ring progress against every later single, that a local single at or below
the floor is never held, and that the merge always drains. It leaves out the
coincidence decisions and gaps, the send side and losses.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time on 2 threads
     - Result
   * - ``kgl_cascade_exchange.m``
     - 3,225,524
     - 84 s
     - no error
   * - ``kgl_cascade_pipeline.m``
     - 79,802
     - 2 s
     - no error

The models found the cases below. Cases 1 to 6 came from the exchange model
run on the plan's rules and on our first fixes. Cases 7 to 9 came from the
pipeline model run on pipelines that lack the stated timing rule. Each is to
become a top-level test of the two-chip bench. That bench comes with the
RTL, so the tests named in the last column do not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 46 30 20

   * - Case
     - What happened
     - Rule that prevents it
     - Test
   * - 1
     - The ring progress was the lower of ``P`` and ``U``. A local single
       released into the hold FIFO was already below ``P``, so the window
       closed over it before it left the hold FIFO.
     - The ring progress is bounded by the FIFO heads.
     - ``kgl_top_cascade_hold_bound``
   * - 2
     - With case 1's rule, a late single at the receive FIFO head held the
       remote bound below the ring progress already handed over.
     - A late head does not bound the ring progress.
     - ``kgl_top_cascade_late_head``
   * - 3
     - A progress packet carrying ``P`` went out ahead of a single still in
       the send FIFO, and the receiver then got a single below its ``Pr``.
     - The progress sent is below the send FIFO head.
     - ``kgl_top_cascade_progress_order``
   * - 4
     - A remote single waited in the receive FIFO while the progress packet
       behind it arrived and set ``Pr``. The late test against ``U`` then
       dropped a single that was on time.
     - The late test compares with ``F`` only.
     - ``kgl_top_cascade_late_floor``
   * - 5
     - Kill all, each chip with singles at two consecutive samples, so all
       four are partners. Chip 0's output stalled with its singles unsent,
       chip 1 timed out and reported its own pair, which the whole ring
       kills. The plan's late-single gap came too late, because the singles
       had not even arrived.
     - A span covered on the time-out alone is a gap.
     - ``kgl_top_cascade_timeout_multiple``
   * - 6
     - Chip 0's output stalled while a remote single sat in its receive FIFO
       under ``Pr``. When ``F`` passed it, it went late outside every
       time-out span, and the ring progress moved past it in the same step.
     - A late single's time is a gap, written with the ring progress that
       passes it.
     - ``kgl_top_cascade_late_in_fifo``
   * - 7
     - With the late test made on arrival and the head seen a cycle later,
       the time base stepped in between, ``U`` passed the single, and the
       ring progress covered a single that had passed the test.
     - The late test is made at the head, against the ``F`` of the same
       stage 0 cycle as ``U``.
     - ``kgl_top_cascade_late_race``
   * - 8
     - With ``P`` one cycle ahead of the hold FIFO head, the ring progress
       covered a local single that was not yet visible.
     - ``P`` is delayed to the hold FIFO's write-to-head latency.
     - ``kgl_top_cascade_progress_align``
   * - 9
     - With stage 1 reading a head that stage 2 was popping, the ring stream
       went back.
     - Stage 1 is idle while stage 2 acts.
     - ``kgl_top_cascade_back_to_back``

To see that the checks can fail, we also ran the exchange model with one rule
changed at a time: each rule of cases 1 to 6 undone, the lost-run gap removed,
the late test made strict, the tie rule of the local single made one unit more
eager, the sequence number of a progress packet taken past the send FIFO, and
decisions taken before the singles of position 1 at ``t(B) + WINDOW`` were in.
All of them failed but one. A lost run found by a progress packet that ends its
gap at that packet's progress, rather than at the horizon, passes, because the
model's progress never lags and each chip has one block. That choice rests on
the argument under Gaps.

Some rules were decided without a case from the models. Sequence numbers also
number the dropped singles. A drop count carried only by the next packet would
be lost for good when that packet is a progress packet and the link loses it,
because progress packets take no number. The split check has no lower bound,
because a lower bound on ``Pr`` would also flag a peer whose output link
stalls. The sequence numbers are 16 bits, the check code is CRC-16 and the gap
table has four entries. The delayed window's gap rule, the gap expiry, the
restart, the split check and the sync rule were worked through by hand and are
not covered by either model.
