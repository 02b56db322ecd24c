Block lane
----------

A lane (``kgl_lane``) turns the samples of one detector block into hit
records. It takes one sample per cycle, the four channels in rotation, and
never stalls. Every sample travels down one pipeline together with a small
token that carries its channel, the number of its instant, its age in instants
since the last clear, the configuration epoch it started in and the run bit of
the cycle it arrived in. Per-channel state (running sums, previous codes,
previous C) lives in four-entry register files that are read and written once
per instant, so every feedback loop has four cycles. Long histories live in the
lane history RAM. The block-level logic (arrival, state machine, pick) runs
once per instant, when channel 3 of that instant reaches it.

The lane is built from seven units:

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``kgl_ingress``
     - lock and tag check, instant numbering, timestamps, pedestal, gain,
       overrange and stuck detection
   * - ``kgl_mwd``
     - first and second MWD, the history RAM and its slot schedule
   * - ``kgl_arrival``
     - deconvolved step D of each channel, the block sum A and the arrival
       compare
   * - ``kgl_shaper``
     - trapezoid, channel thresholds, baseline windows, energy pick
   * - ``kgl_cft``
     - C, the six-stage restoring divider, crossing search, walk table
   * - ``kgl_hitdet``
     - block state machine, arrival outcomes, commit handshake, time base
       steps
   * - ``kgl_hit_record``
     - timing channel, walk correction, hit record or drop

Pipeline
^^^^^^^^

Stage k holds channel c of instant n in cycle t0(n) + c + k, where t0(n) is
the cycle in which channel 0 of instant n is on ``lane_sample``. A stage holds
one add or one multiply of at most 16 x 16 bits. The gain and 1/tau products
are split into two partial products with 8-bit halves of the constant and
summed in the next stage. Every multiply starts from flops, so its constant
is picked from the configuration one stage ahead.

Every sign extension in the lane is written out as a replicated sign bit, and
both operands of a signed product are extended to the product width before
the multiply. We do not rely on context width or on the signedness rules of an
expression, because a part select, a concatenation and an element of a packed
array are unsigned even where the whole is declared signed, and one unsigned
operand makes the whole expression unsigned. With both operands already at
the product width, a signed and an unsigned multiply give the same bits, so
the result does not depend on how a tool extends them. The gain product at
16-bit samples failed at the top level in the earlier form
(``s * $signed({1'b0, gain[7:0]})`` into a wider result).

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - sample on the port, ``TS(n)`` and the run bit taken in this cycle
   * - 1
     - input register, lock and tag check, instant number, age and epoch
   * - 2
     - ``s = r - PEDESTAL``, overrange, compare with the previous code,
       ``GAIN_c`` picked
   * - 3
     - gain partial products, stuck run counter
   * - 4
     - x with rounding, stuck compare, read of x[n-m1] issued
   * - 5
     - x gathered, word written on channel 3, ``INV_TAU1_c`` picked, x[n-1]
       read for the arrival step
   * - 6 to 9
     - first MWD: difference, S1 read and partial products, product and S1
       update, sum, saturation; read of y1[n-m2] issued at 9
   * - 10
     - y1 gathered, word written on channel 3, ``INV_TAU2_c`` picked
   * - 11 to 14
     - second MWD in the same four steps (single mode passes y1), read of
       y[n-L] issued at 14
   * - 6 to 12
     - arrival step D of each channel and the arrival decision, in parallel
       with the MWD (see Arrival detector)
   * - 15
     - y gathered and written on channel 3, read of y[n-d] issued, channel
       threshold compare, ``K`` picked
   * - 16 to 17
     - trapezoid T; K*y and C; arrival flag carried to the block stage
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

Arrival detector
^^^^^^^^^^^^^^^^

``kgl_arrival`` forms the first deconvolution step of every channel,
D = x[n] - x[n-1] + ((x[n-1] * INV_TAU1 + 2^15) >>> 16), next to the first
MWD. It takes x and the picked ``INV_TAU1_c`` from the MWD's stage-6
registers, so the only new per-channel state is x[n-1], a four-entry register
file written at stage 5. On the first instant after a clear (age 0) the read
returns zero. The product is split into two 8-bit partial products like the
MWD's, and the steps are one operation each:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 5
     - x[n-1] read, x[n] written
   * - 6
     - x[n] - x[n-1], both partial products of x[n-1] * ``INV_TAU1_c``
   * - 7
     - rounded product
   * - 8
     - D of the channel
   * - 9
     - block sum of D over the four channels, complete with channel 3
   * - 10
     - A = sum of this instant and the previous one, threshold picked by epoch
   * - 11
     - A >= ``ARRIVAL_THRESH`` and the crossing test against the previous A
   * - 12 to 17
     - the arrival flag follows channel 3 to the block stage

The widths follow from ``|x| < 2^(SW+2)``, so D needs SW + 5 bits, A needs
SW + 8, and the compare is made one bit wider than both A and the 20-bit
threshold, which is zero-extended. At 16-bit samples A is 24 bits. The previous A is
compared in the same stage, and on the first instant after a clear it reads as
0, so that instant is an arrival only when the threshold is above 0.

Configuration and apply
^^^^^^^^^^^^^^^^^^^^^^^

A locked lane looks at ``ctrl_lane_commit`` once per instant, at the block
step, and takes it in idle or busy. ``lane_ctrl_commit_ack`` follows one cycle
later, and ``ctrl_lane_commit`` must be held until then. The controller takes
the commit at the end of the acknowledge cycle, and for a commit taken at the
step of instant n the next channel 3 on the port belongs to instant n + 5. We
therefore decide the commit at the block step of n + 5 and not at n. The
instants n + 1 to n + 4 arrived before the commit and are handled as usual, so
a hit can still open among them. At the step of n + 5 an idle block starts its
drain with that instant, and a busy block finishes its hit and drains from
a + Heff on. Either way the drain covers 32 instants (D to D + 31), and
``lane_ctrl_apply`` pulses two cycles before channel 0 of instant D + 32
reaches the port. That instant is the first one after the clear and starts the
settle with the new configuration.

Which of the two ways a commit takes is decided on the lock at the start
step, and the block stage cannot tell that, because it runs 19 cycles behind
the port. ``ctrl_lane_time_step`` is high in the cycle in which the count
takes a new value, one cycle after the step itself, so the lane predicts each
step from the phase of the previous strobe. The lock after the port cycle of
a step shows on ``ingress_hitdet_locked`` two cycles later, and that is also
the first cycle in which the controller offers a commit started at the step.
An offer that first appears in a later cycle of the instant would be taken
as started at that same step, so the controller must open every offer in
exactly this cycle. The lane looks at the commit in that cycle:

* A lane that is disabled or unlocked takes it at once and drains by the time
  base, unless a drain is still running (a drain by the time base, or a drain
  by instants before its apply).
* A locked lane leaves the decision to the block step of instant n - 5, as
  above. A lane that locked again within the last 31 cycles can still show
  instants from before that clear at the block stage, so it refuses the
  commit, which stays pending. It would refuse it anyway a few instants
  later, because a relock keeps the block in settle for at least 9 instants.

For example, with the start step in cycle S, a relock on a tag-0 sample in
cycle S - 1 or earlier leaves the commit pending until the block is idle
again, and a relock in cycle S or later finds the commit already taken and
becomes part of its drain.

A drain by the time base counts 32 time base steps, starting with the first
one after the start step, and pulses ``lane_ctrl_apply`` in the cycle after
the last one, so without a sync the apply comes 128 cycles after the start
step. An accepted sync restarts the phase, and the drain counts it as a step
only when it lands in phase 3, where the lane had predicted one anyway. After
this apply the clear meets the sample that was on the port in the apply cycle.
A lane enabled by the commit therefore locks on the first valid tag-0 sample
from the apply cycle on, and the controller must show the new settings in the
cycle after the apply, when that sample is at stage 1. The state shows such a
drain from 19 cycles after its first step, when a marker sent then would reach
the block stage, so it lines up with the states of the instants around it.

A lane that locks again inside a drain by the time base stays in that drain,
and its instants are drain instants (an arrival among them is a drain loss).
The step counter goes on as before, so the apply stays at the 32nd step, but
while the lane is locked dead time counts the instants and not the steps (see
Status and events). A relock in the very cycle of the start step brings its
first instant to the block stage in the cycle before the drain shows, and
``show_now`` holds that instant in the drain rather than letting it start a
settle.

The clear of such an apply meets the sample of the apply cycle. A relocked
lane whose instants are out of phase with the time base is then in the middle
of an instant. That instant is dropped, because its last samples belong to the
new settings. For example, with the start step in cycle S and a relock on a
tag 0 in cycle S + 1, the drain instants start in cycles S + 1 to S + 121, and
the instant that starts in S + 125 is lost because its channel 3 comes in the
apply cycle.

The ingress takes every clear before its tag check, after either kind of
drain and whether the lane is in phase or not. A valid tag 0 in the cycle of
the clear starts a fresh instant (age 0) and keeps or takes the lock, and any
other sample sends an unlock marker instead of a tag error, so the lane waits
for the next tag 0. A lane in phase that sees no valid tag 0 there therefore
records no tag error either. An out-of-phase lane that locks on that tag 0
hands a fresh channel 0 to the MWD right behind the channels of its dropped
instant, with no marker between them. Every register file reads zero for an
instant of age 0, so the dropped channels leave nothing behind.
``kgl_hitdet_input_chk`` allows this restart of the rotation only in drain or
unlocked with no hit leaving, which is where a clear can happen, and the M06
proof assumes the same.

A commit that was written during a drain by instants stays pending through it.
When the lane has lost its lock in that drain, the first start from its apply
on finds the lane unlocked and takes the commit, and the new drain by the time
base starts while the last instants of the old drain are still on their way to
the block stage. Those instants still count as drain instants of the old drain,
and the balance of the new one starts only when its first step reaches the
block stage (``show_now``).

A tag error that meets a taken commit before its drain has begun also turns it
into a drain by time base steps. That covers a commit still waiting for its
deciding instant, a busy block that was to drain after its hit, and an error
inside instant a + Heff that breaks the instant the drain was to start with.
The steps are counted from the later of the acknowledge and the port cycle of
the error. The error marker reaches the block stage 18 cycles after that port
cycle, so the steps in between are taken at once. Without a sync there are
four or five of them. A sync accepted in those cycles restarts the phase and
can leave fewer, so the lane does not derive them from the phase. It keeps
their number in ``marker_ticks_q``, which goes up with each step and down with
each step that leaves the step line (see Status and events), and so always
holds the steps of the last 18 cycles. For example, with a step in port
cycle P + 1 and a sync accepted in phase 2 in cycle P + 4, the next steps come
in P + 8, P + 12 and P + 16. A marker from cycle P then finds four steps,
where the phase at the block stage would give five.

The effective hold-off is formed in two cycles after a configuration change.
The three candidates (``H``, ``G + L + 1`` and ``m + d + 1``) are registered
first, and the maximum and the clamps follow in the next stage. The first hit
after an apply opens after settle, long after both cycles.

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
   * - commit taken at the step of instant n
     - decided at the step of n + 5
   * - apply pulse after the block step of the first drain instant
     - 105 cycles
   * - apply pulse of a drain by time base steps
     - one cycle after the 32nd step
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
* ``s = r - PEDESTAL_c`` uses the low SW bits of ``PEDESTAL_c``.
* The protection interval is not cleared by a clear. It counts instants and
  stops while the lane is unlocked.
* "Not stuck" in the qualification of a channel means not stuck at instant a.
* The instant of the first baseline update is the last instant of settle, and
  the block is idle from the next instant.
* A rejected pile-up hit that also has no time counts once, in ``PILEUP``.
* A lane that locks again on a tag-0 sample in the cycle of the start step is
  unlocked at that step. Its relock is part of the drain by the time base.
* A lane that is locked at the start step but was cleared by a relock after
  instant n - 5 refuses the commit, since that instant is not one of its own.
* In a drain by the time base, a step counts as dead time when the lane is
  unlocked at it, that is unlocked after the sample of the cycle before the
  step, as for the lock at the start step. A relocked lane out of phase with
  the time base therefore counts 31 instead of 32 when it stays locked to the
  apply, because its last instant straddles the apply.
* The dead time that a lock lost inside a drain by the time base raises is
  compared with the steps up to the cycle of the sample that broke the lock,
  that cycle included.

Status and events
^^^^^^^^^^^^^^^^^

``lane_ctrl_state`` is shown one cycle after the block step that decides it.
A hit opened at a makes the block busy from a + 1, so that change is decided
one instant ahead, while drain and settle are decided at the step of their own
first instant. The table gives the first cycle in which the new state is shown,
with k the first instant in that state and t0(k) the cycle in which its
channel 0 is on ``lane_sample``.

.. list-table::
   :header-rows: 1

   * - Change
     - k
     - Shown from
   * - idle to busy
     - a + 1
     - t0(k) + 18
   * - busy to idle, busy to drain
     - a + Heff
     - t0(k) + 18
   * - settle to idle
     - the instant after the first baseline update
     - t0(k) + 20
   * - idle to drain
     - the instant that decides the commit
     - t0(k) + 22
   * - drain to settle, relock to settle
     - the first instant after the clear
     - t0(k) + 22
   * - to unlocked or disabled
     - none
     - 19 cycles after the sample that broke the lock, or that met the
       clear, was on ``lane_sample``
   * - to drain, lock lost with a commit taken
     - none
     - 19 cycles after the sample that broke the lock was on ``lane_sample``
   * - to drain by the time base
     - none
     - 18 cycles after the count takes the value of the first drain step,
       which a sync accepted after the start step can delay
   * - drain to unlocked, lock lost in a drain by instants from D in a cycle
       before its apply in t0(D) + 126
     - none
     - t0(D) + 147, 19 cycles after the sample that meets the clear in
       t0(D) + 128, or never when that sample is a valid tag 0
   * - drain to unlocked, relock inside a drain by the time base, whether or
       not the lock is lost again in it
     - none
     - 19 cycles after the apply step, or never when the sample of that
       cycle is a valid tag 0

Instant k of the changes decided ahead (to busy, out of busy and settle to
idle) can still be abandoned after the decision, and its state must then never
be shown. At the block step of k - 1 the samples of k are at stages 14 to 17,
and at the baseline update that ends settle its last two samples are at stages
16 and 17. A marker among them holds the state shown before the change
(``display_hold_q``) until the marker reaches the block stage, and from the
next cycle the state shows what the loss gives, 19 cycles after the sample
that broke the lock. A marker that meets the baseline update at the block
stage wins over it. For example, with a hit opened at a and a wrong tag in
slot 2 of a + 1, the state stays idle and shows unlocked from t0(a + 1) + 21.

``lane_ctrl_baseline_valid`` is the shaper's flag, set by a baseline update
and cleared at the first instant after a clear, masked by ``baseline_stale_q``
from the cycle after ``lane_ctrl_apply``. We need the mask because a block
that the apply disables never has another instant, so the shaper never sees
its clear.

A tag error marker inside a drain changes the state only when its port cycle
is the apply cycle or later. The marker reaches the block stage 18 cycles
after its port cycle, so a loss from channel 0 of D + 27 on would find the
apply pulse already past. We therefore compare the two in port order. The
apply leaves the step line with its own port cycle (``step_block.apply``),
and a marker that comes before it leaves the state at drain (``timed_block``
for a drain by the time base, ``instants_block`` for one by instants). A
lane that lost its lock earlier in a drain by instants then shows unlocked
only when the clear meets a sample that is not a valid tag 0, which sends an
unlock marker. A relock before the apply brings instants of the old epoch,
and those are drain instants, so the state stays at drain throughout. For
example, with a loss in cycle t0(D) + 117 and a relock on the tag 0 of
t0(D) + 120, the state stays at drain and shows settle from t0(D) + 150. With
a loss in t0(D) + 108 and tag 2 in t0(D) + 128, it shows unlocked from
t0(D) + 147 and settle 22 cycles after the next valid tag 0.

``lane_ctrl_events`` carries one record per cycle, and each event is counted
in exactly one cycle. Arrival outcomes, dead instants and abandoned hits are
strobed one cycle after the block step, no-time drops and reject recounts with
the hit record, tag errors from the sequencer and overrange and stuck events
from the ingress. The run bit of an instant is the one it carries, so an
arrival or a dead instant counts when ``ctrl_lane_run`` was set as its
channel 3 arrived. More than one dead time event in a cycle is owed
(``dead_owed_q``) and strobed in the following free cycles.

``OVERRANGE`` counts only the samples of completed instants. The ingress keeps
the count of the instant in progress at stage 2 (``overrange_count_q``) and
strobes the whole count, 0 to 4, in the 3-bit ``overrange`` field with the
channel-3 sample. Channel 0 restarts the count, so an instant cut by a tag
error or a clear strobes nothing. The overrange flag of a hit is taken from the
per-sample bit in the token and does not depend on this count.

The stuck state of a channel (``lane_ctrl_stuck``) follows completed
instants only. Stage 4 compares the run counter with the limit for every
sample, but keeps the result and the entry (stuck now, not stuck in the last
completed instant) of channels 0 to 2 in ``stuck_pending_q`` and
``entry_pending_q``. The channel-3 sample then writes all four stuck bits.
Channel 0 of the next instant overwrites the pending bits, so an instant cut
by a tag error or a clear leaves nothing behind, as with ``OVERRANGE``. The
entries of a completed instant leave one per cycle through a 3-bit shift
register (``entry_left_q``), each four cycles after its own sample. The four
samples of a completed instant come in consecutive cycles, so the register is
empty before the next channel 3 reaches stage 4. The samples of an abandoned
instant still write ``run_q``, but the next instant is always the first after
a clear, which restarts every run at 0 without reading it. The channel-0
sample of that first instant clears all four stuck bits. An apply that
disables the block, or whose clear finds no valid tag 0, sends no such
instant, so its disable or unlock marker clears them when it passes stage 4.

Steps of a drain by the time base are counted at the block stage. Every step
enters a 16-stage line (``step_line_q``) two cycles after its port cycle, with
the run bit of that cycle and the lock after it, and leaves the line 18 cycles
after the port cycle, together with a marker from that cycle. Steps, instants
and tag errors of the drain are therefore taken in the order they had at the
port, whatever the 19 cycles between the port and the block stage hold.

* An unlocked step of the run is strobed.
* A locked step of the run lowers the balance (``balance_q``), and an instant
  of the drain with the run bit raises it. The balance is the dead time of the
  drain so far less its steps of the run.
* A tag error marker inside the drain strobes the missing dead time when the
  balance is negative and clears it, which raises the dead time to the steps
  so far.
* A drain started by a tag error marker also takes the steps still in the
  line, less the ones up to the acknowledge (``skip_ticks_q``). Both numbers
  come from counts of real steps (``marker_ticks_q`` and ``ack_ticks_q``), so
  they hold whatever syncs were accepted in those cycles.

The apply leaves the line with the port cycle it happened in
(``step_block.apply``), so steps and tag errors from after the apply are not
part of the drain.

Steps of a drain by instants while the lane is unlocked are strobed two cycles
after the step. The steps between a lost lock and the block step that starts
a drain by instants come before the block stage knows of the drain, so each
enters the line with a ``lost`` flag, and ``lost_ticks_q`` counts the flagged
steps in the line. The drain takes them all when it starts, whether or not
the lane has locked again since. Every step in the line is later than
channel 3 of the instant at the block stage, and a loss before that channel 3
would have abandoned the instant, so every flagged step is owed. For
example, with a loss in cycle t0(D) + 5 and a relock on the tag 0 of
t0(D) + 16, the drain starts at t0(D) + 21 and takes the unlocked steps of
t0(D) + 9 and t0(D) + 13 from the line. The line marks all of these steps as
counted. A tag error inside instant a + Heff turns a drain that had just
begun by instants into one by the time base, and the mark keeps those steps
from being counted again.

A reject recount that meets a pile-up arrival in the same cycle waits one
cycle. ``lane_ctrl_walk_data`` returns the walk entry at
``ctrl_lane_walk_index`` one cycle after the index is presented. The walk
table is not reset and takes ``ctrl_lane_walk_data`` at the end of every cycle
in which ``ctrl_lane_walk_write`` is high. The control unit drives the strobe
from a flop and the index and data from flops without reset, so a reset never
writes the table.

Snapshots
^^^^^^^^^

``kgl_snapshot`` keeps the raw codes of the last 256 instants in a ring and
copies the window of a chosen hit into the block's packet buffer, where the
egress reads it. Ring and packet buffer are both ``kgl_ram_1r1w`` of 256 x 64
bits (two ``fakeregfile_128x64`` each). The ring is written by the instants
and read by the copy, and the packet buffer is written by the copy and read by
the egress, so every RAM port has a single user.

The ring address is the instant number modulo 256. The raw codes come from
``lane_sample`` through four registers, which lines them up with the ingress
token at stage 4. Channels 0 to 2 are gathered there and the word goes into
the ring with channel 3, in cycle t0(n) + 7. Every instant of a locked lane is
written and the ring is never stopped. The time count is caught at every valid
tag-0 sample and kept at stage 4 in an eight-entry table by instant number,
from which the hit takes ``TS(a)``. A second tag 0 inside an instant is a tag
error that abandons it, or meets a clear that drops it, so the table holds the
count of channel 0 for every instant that completes.

Windows
~~~~~~~

When a hit opens (``hitdet_cft_search_start``, cycle t0(a) + 22) the lane sets
up its window. It holds ``TS(a)``, ``PRE`` and the word count after the clamp,
the number of instants from a to a + POST - 1 that are not written yet, and a
broken flag. The flag is set at once when the age of a is below ``PRE``, that
is when the ring was cleared within ``PRE`` instants before a. The age of a is
the age of the newest written instant minus their distance. Ages saturate at
63, well above the largest ``PRE``, so this is exact where it matters. After
that, a fresh instant (age 0) or a tag error, unlock or disable marker that
arrives while instants of the window are still missing breaks the window.

The next hit can open in t0(a + Heff) + 22, five cycles before this hit is on
``lane_build_hit_valid``. The window therefore moves to a second register when
the block leaves busy, and the delivered hit finds it there.

A hit on ``lane_build_hit_valid`` with ``BLK_CTRL.SNAPSHOT`` and
``CTRL.SNAPSHOT`` set steps the prescaler. With ``PRESCALE`` = 3, for example,
the third, sixth and ninth such hit after a clear request a snapshot. The
restart at a clear is taken from the ring write of the fresh instant, 24 cycles
later. That is the cycle in which a hit ending at the block step of that
instant would be delivered, so the prescaler sees hits and clears in the order
of their instants.

Copy
~~~~

A requested window is decided in the first cycle in which it is complete or
broken and the copy engine is idle.

.. list-table::
   :header-rows: 1

   * - Window
     - Outcome
   * - broken
     - dropped, ``snapshot_drop`` strobed
   * - longer than the free words, or 16 descriptors already queued
     - dropped, ``snapshot_drop`` strobed
   * - otherwise
     - copied

The copy reads one ring word per cycle, from a - PRE upwards, and writes it
into the packet buffer in the next cycle. A region starts where the previous
one ended, so regions are contiguous modulo 256 and leave the buffer in the
order they were written. The descriptor queue (``kgl_fifo``, 16 entries) holds
length, ``PRE`` and ``TS(a)``. The address shown to the egress is a head
register that steps by the popped length, and the free word count takes the
length at the copy start and gives it back in the cycle after the pop. The
descriptor is queued at the copy start, and ``lane_egress_snap_valid`` stays low
while the only queued descriptor is still being copied.

The copy never waits for a busy copy engine in practice. Hits are at least 24
instants apart and a copy takes at most 34 cycles. Because ``Heff`` is at most
192, the oldest word a copy reads is at most 229 instants old, inside the 256
of the ring.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - ring write of instant n
     - t0(n) + 7 cycles
   * - copy start, window complete at delivery
     - one cycle after ``lane_build_hit_valid``
   * - copy start, window still filling at delivery
     - t0(a + POST - 1) + 8 cycles
   * - descriptor shown, queue otherwise empty
     - copy start + length + 2 cycles
   * - next descriptor, or valid low, after a pop
     - next cycle
   * - words free again after a pop
     - next cycle

Where the interface specification is open, the capture decides as follows.

* At most 16 descriptors wait. A snapshot that finds the queue full is dropped
  and counted like one that does not fit. Up to 16 words per snapshot the queue
  is the limit, above 16 words the free space.
* A tag error that comes after the hit left but before the last instant of
  its window is written drops the snapshot, as a clear would.
* Snapshots already in the packet buffer survive an apply and a tag error. Only
  reset empties the buffer.

``kgl_snapshot_chk`` checks the capture.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertions
   * - free words plus the words of queued descriptors equal 256, and the
       pointers agree
     - ``a_space_*``, ``a_copy_fits``
   * - no push into a full descriptor queue, pops only of a shown descriptor,
       legal descriptors
     - ``a_queue_*``, ``a_pop_shown``, ``a_desc_legal``
   * - egress reads only inside the region of the shown descriptor
     - ``a_read_in_head``
   * - every copied word is the instant meant, less than 256 instants old,
       with no clear inside the window
     - ``a_copy_word_*``
   * - copy writes stay inside the new region
     - ``a_copy_target_inside``
   * - a window is decided before the next hit leaves busy
     - ``a_request_kept``
