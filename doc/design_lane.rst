Block lane
----------

A lane (``kgl_lane``) turns the samples of one detector block into hit
records. It takes one sample per cycle, the four channels in rotation, and
never stalls. Every sample travels down one pipeline together with a small
token that carries its channel, the number of its instant, its age in instants
since the last clear and the configuration epoch it started in. Per-channel
state (running sums, previous codes, previous C) lives in four-entry register
files that are read and written once per instant, so every feedback loop has
four cycles. Long histories live in the lane history RAM. The block-level logic
(arrival, state machine, pick) runs once per instant, when channel 3 of that
instant reaches it.

The lane is built from five units:

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``kgl_ingress``
     - lock and tag check, instant numbering, timestamps, pedestal, gain,
       overrange and stuck detection
   * - ``kgl_mwd``
     - first and second MWD, the history RAM and its slot schedule
   * - ``kgl_shaper``
     - trapezoid, channel thresholds, baseline windows, energy pick
   * - ``kgl_cft``
     - C, the six-stage restoring divider, crossing search, walk table
   * - ``kgl_hitdet``
     - arrival detector, block state machine, commit handshake, hit record

Pipeline
^^^^^^^^

Stage k holds channel c of instant n in cycle t0(n) + c + k, where t0(n) is
the cycle in which channel 0 of instant n is on ``lane_sample``. A stage holds
one add or one multiply of at most 16 x 16 bits. The gain and 1/tau products
are split into two partial products with 8-bit halves of the constant and
summed in the next stage.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - sample on the port, ``TS(n)`` taken in this cycle
   * - 1
     - input register, lock and tag check, instant number, age and epoch
   * - 2
     - ``s = r - PEDESTAL``, overrange, compare with the previous code
   * - 3
     - gain partial products, stuck run counter
   * - 4
     - x with rounding, stuck compare, read of x[n-m1] issued
   * - 5
     - x gathered, word written on channel 3
   * - 6 to 9
     - first MWD: difference, S1 read and partial products, product and S1
       update, sum, saturation; read of y1[n-m2] issued at 9
   * - 10
     - y1 gathered, word written on channel 3
   * - 11 to 14
     - second MWD in the same four steps (single mode passes y1), read of
       y[n-L] issued at 14
   * - 15
     - y gathered and written on channel 3, read of y[n-d] issued, channel
       threshold compare, block sum Y
   * - 16 to 17
     - trapezoid T; K*y and C; F = Y[n] - Y[n-2]; arrival compare
   * - 18
     - energy pick and baseline window values; C[n-1], crossing and divider
       operands
   * - 19 to 24
     - one quotient bit per stage
   * - 21
     - block step of instant n (channel 3 at stage 18 of the block pipeline)
   * - 22
     - baseline window step, BASE one cycle later
   * - 25
     - CFT search

History RAM
^^^^^^^^^^^

The RAM is a ``kgl_ram_1r1w`` of 128 words of 4 x HW bits. A word holds one
instant of all four channels of one stream, and the address is a region and
the instant number modulo 32. Three of the four regions are used (x, y1 and
y). Each stream reads its word once per instant on channel 0 and keeps it in a
scatter register for the four channels, and each write gathers the four
channels and goes out on channel 3. The table gives the cycle of each access
for the work of instant n, counted from t0(n). The slot is that cycle modulo 4,
so no two reads and no two writes ever meet.

.. list-table::
   :header-rows: 1

   * - Access
     - Stage
     - Cycle
     - Slot
   * - read x[n-m1]
     - 4
     - t0(n) + 4
     - 0
   * - read y1[n-m2]
     - 9
     - t0(n) + 9
     - 1
   * - read y[n-L]
     - 14
     - t0(n) + 14
     - 2
   * - read y[n-d]
     - 15
     - t0(n) + 15
     - 3
   * - write x[n]
     - 5
     - t0(n) + 8
     - 0
   * - write y1[n]
     - 10
     - t0(n) + 13
     - 1
   * - write y[n]
     - 15
     - t0(n) + 18
     - 2

The word of y[n-1] is written in cycle t0(n) + 14 and read for d = 1 in cycle
t0(n) + 15, so the shortest CFT delay needs no bypass register. A read at a
distance of 32 is made before the same address is overwritten with instant n. A
read further back than the age of its instant is not issued and returns zero,
which is how history before a clear reads as zero without clearing the RAM.

After a relock the slots of new instants can shift against instants still in
flight. The older instant is then from before the clear, so the youngest
request takes the slot. ``kgl_mwd_chk`` asserts that slots only meet within
the first instants after a clear.

Configuration and apply
^^^^^^^^^^^^^^^^^^^^^^^

A commit is accepted at a block step in idle or busy, and in any cycle while
disabled or unlocked, and ``lane_ctrl_commit_ack`` pulses once.
``ctrl_lane_commit`` must be held until the acknowledge. A busy block finishes
its hit first. The drain then covers 32 instants (D to D + 31), and
``lane_ctrl_apply`` pulses two cycles before channel 0 of instant D + 32
reaches the port. That instant is the first one after the clear and starts the
settle with the new configuration. The controller must have copied shadow to
active by the cycle after the next one. A disabled or unlocked block counts
the 32 instants as 128 cycles.

Instants of the drain are still in the pipeline when the active configuration
changes, and their arrivals must be decided under the old one. The lane
therefore keeps a copy of ``ctrl_lane_cfg`` taken in the apply cycle, and a
stage reads its fields from that copy for tokens of the old epoch. Only the
ingress, MWD and arrival fields are read from it, so synthesis keeps those
(about 300 flops).

Latency and throughput
^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - block step of instant n
     - t0(n) + 21 cycles
   * - ``lane_build_hit_valid`` of a hit opened at a
     - t0(a + Heff) + 27 cycles
   * - apply pulse after the block step that starts a drain
     - 109 cycles
   * - samples
     - one per cycle, no stall
   * - hits
     - at most one per Heff instants (24 or more)

For example, with Heff = 24 a hit opened at instant a leaves the lane
24 x 4 + 27 = 123 cycles after channel 0 of instant a was received.

Decisions of the lane
^^^^^^^^^^^^^^^^^^^^^

The interface specification leaves a few points open, and the lane settles
them as follows.

* The sample of a tag error is never used to relock, even when it is a valid
  tag 0. The lane locks on the next valid tag-0 sample.
* A tag error during a drain does not stop the drain. The apply follows at its
  time, and the next lock starts the settle.
* ``ARRIVAL_THRESH`` is a signed 20-bit value, like ``THRESH_c``.
* ``s = r - PEDESTAL_c`` uses the low SW bits of ``PEDESTAL_c``.
* The protection interval is not cleared by a clear. It counts instants and
  stops while the lane is unlocked.
* "Not stuck" in the qualification of a channel means not stuck at instant a.
* The instant of the first baseline update is the last instant of settle, and
  the block is idle from the next instant.
* A rejected pile-up hit that also has no time counts once, in ``PILEUP``.
* A commit accepted at the step that opens a hit waits for that hit, as in
  busy.

Status and events
^^^^^^^^^^^^^^^^^

``lane_ctrl_events`` carries one record per cycle, and each event is counted
in exactly one cycle. Arrival outcomes, dead time and abandoned hits are
strobed one cycle after the block step, no-time drops and reject recounts with
the hit record, tag errors from the sequencer and overrange and stuck events
from the ingress. A reject recount that meets a pile-up arrival in the same
cycle waits one cycle. ``lane_ctrl_walk_data`` returns the walk entry at
``ctrl_lane_walk_index`` one cycle after the index is presented.

The snapshot ring and packet buffer are not built yet. The snapshot outputs
are held at zero and no snapshot is ever reported.
