Cascade model checking
======================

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
pipeline model run on pipelines that lack the stated timing rule. The last
column names the unit test that drives each case as a directed case, and the
proof that covers it where there is one. None of them has a top-level test of
its own on the two-chip bench yet. The two-chip tests reach cases 5 and 6
only through their stalls and late singles (see the test plan).

.. list-table::
   :header-rows: 1
   :widths: 4 46 30 20

   * - Case
     - What happened
     - Rule that prevents it
     - Covered by
   * - 1
     - The ring progress was the lower of ``P`` and ``U``. A local single
       released into the hold FIFO was already below ``P``, so the window
       closed over it before it left the hold FIFO.
     - The ring progress is bounded by the FIFO heads.
     - ``kgl_cascade_ring``
   * - 2
     - With case 1's rule, a late single at the receive FIFO head held the
       remote bound below the ring progress already handed over.
     - The ring progress never falls below its last value. (Our first rule,
       that a late head does not bound it, let the ring progress pass a
       single waiting behind the late head, which the unit test of the RTL
       found with a receive FIFO deeper than the model's.)
     - ``kgl_cascade_ring``
   * - 3
     - A progress packet carrying ``P`` went out ahead of a single still in
       the send FIFO, and the receiver then got a single below its ``Pr``.
     - The progress sent is below the send FIFO head.
     - ``kgl_cascade_link``
   * - 4
     - A remote single waited in the receive FIFO while the progress packet
       behind it arrived and set ``Pr``. The late test against ``U`` then
       dropped a single that was on time.
     - The late test compares with ``F`` only.
     - ``kgl_cascade_ring``, proof ``kgl_cascade_late``
   * - 5
     - Kill all, each chip with singles at two consecutive samples, so all
       four are partners. Chip 0's output stalled with its singles unsent,
       chip 1 timed out and reported its own pair, which the whole ring
       kills. The plan's late-single gap came too late, because the singles
       had not even arrived.
     - A span covered on the time-out alone is a gap.
     - ``kgl_cascade_ring`` (the time-out gap)
   * - 6
     - Chip 0's output stalled while a remote single sat in its receive FIFO
       under ``Pr``. When ``F`` passed it, it went late outside every
       time-out span, and the ring progress moved past it in the same step.
     - A late single's time is a gap, written with the ring progress that
       passes it.
     - ``kgl_cascade_ring``
   * - 7
     - With the late test made on arrival and the head seen a cycle later,
       the time base stepped in between, ``U`` passed the single, and the
       ring progress covered a single that had passed the test.
     - The late test is made at the head, against the ``F`` of the same
       stage 0 cycle as ``U``.
     - ``kgl_cascade_ring``, proof ``kgl_cascade_late``
   * - 8
     - With ``P`` one cycle ahead of the hold FIFO head, the ring progress
       covered a local single that was not yet visible.
     - ``P`` is delayed to the hold FIFO's write-to-head latency.
     - ``kgl_cascade_ring``
   * - 9
     - With stage 1 reading a head that stage 2 was popping, the ring stream
       went back.
     - Stage 1 is idle while stage 2 acts.
     - ``kgl_cascade_ring``, proof ``kgl_cascade_ring_order``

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
