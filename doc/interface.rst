Kinglet-DAQ interface specification
===================================

Kinglet-DAQ turns the ADC samples of ``NUM_BLOCKS`` detector blocks, four
channels each, into a time-ordered stream of singles and of prompt and delayed
coincidences. Everything runs on one clock, ``clk`` (450 MHz). The ADCs sample
at a quarter of that rate, so one *sample instant* lasts four clock cycles and
each lane carries its four channels in rotation. This document gives every rule
that can be seen at the ports and registers. A reference model written from it
alone must agree with the chip bit for bit wherever this document says the
result is exact.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Legal range
     - Meaning
   * - ``NUM_BLOCKS``
     - 16
     - 4 to 32
     - detector blocks, one lane each
   * - ``SAMPLE_WIDTH``
     - 14
     - 12 to 16
     - ADC code width (SW below)
   * - ``MERGE_DEPTH``
     - 128
     - 64 to 512, a power of two
     - entries of the shared singles buffer

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, 450 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``lane_sample``
     - in
     - ``NUM_BLOCKS`` x SW
     - raw ADC code of each lane, unsigned
   * - ``lane_tag``
     - in
     - ``NUM_BLOCKS`` x 2
     - channel of the sample
   * - ``lane_valid``
     - in
     - ``NUM_BLOCKS``
     - sample valid
   * - ``sync``
     - in
     - 1
     - scanner sync, one-cycle pulse
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr``
     - in
     - 16
     - byte address
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - write strobes
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1 each
     - transfer done, error
   * - ``m_axis_tdata``
     - out
     - 64
     - output stream data
   * - ``m_axis_tvalid``, ``m_axis_tlast``
     - out
     - 1 each
     - beat valid, last beat of a packet
   * - ``m_axis_tready``
     - in
     - 1
     - sink ready
   * - ``m_casc_*``, ``s_casc_*``
     - out, in
     - 64 + 3 each
     - cascade link to the other chip (see Cascade port)

Lane ``b`` occupies bits ``b*SW +: SW`` of ``lane_sample`` and ``2*b +: 2`` of
``lane_tag``. In the text below, SW is ``SAMPLE_WIDTH`` and HW = SW + 4 is the
width of the filter history words.

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer, so the logic leaves reset on the second rising edge of ``clk``
after ``rst_n`` rises. We call the cycle after that edge the first cycle after
reset. While reset is asserted and until that edge:

* ``apb_pready`` and ``apb_pslverr`` are low and no APB transfer completes. A
  transfer that is pending when reset ends completes normally, as if it had
  started in the first cycle after reset.
* ``m_axis_tvalid`` is low.
* Lane inputs are ignored. A sample in the first cycle after reset is
  processed by the rules below (in practice every block is disabled then).

Reset returns every register to its reset value, clears every counter, queue,
buffer and window, sets the time base to 0 and disables every block. It leaves
the contents of the walk, position and calibration tables untouched, so
software loads them after power-up. A ``TABLE_DATA`` write that is under way
when ``rst_n`` falls either writes the entry it addresses with its data, or
writes nothing. There is a single reset for the whole chip.

Time
----

Time is a 54-bit value: a 48-bit sample count above a 6-bit fraction (1/64
sample, 139 ps). Every comparison of two times is made on their difference
modulo 2^54 read as a signed number, so the counter may wrap anywhere, and
every sum wraps modulo 2^54. Sample counts alone compare the same way modulo
2^48.

The time base is a 48-bit count with a two-bit phase. The phase steps every
cycle and the count steps when the phase goes from 3 to 0. Both are 0 in the
first cycle after reset. The timestamp ``TS(n)`` of a lane's sample instant
``n`` is the time base count in the cycle in which that lane's channel-0
sample is received. A fixed skew between lanes is therefore a fixed per-block
offset, which the per-block coarse offset removes.

Sync
^^^^

A ``sync`` pulse is *accepted* only when ``CTRL.RUN`` is clear and
``STATUS.IDLE`` is set in the cycle it arrives. Then, in the next cycle, the
count is loaded from ``SYNC_VALUE`` and the phase restarts at 0. Any other
sync is counted in ``SYNCS_IGNORED`` and changes nothing. With
``CASC_CTRL.ENABLE`` set, a sync is accepted only when
``CASC_STATUS.PEER_IDLE`` is set as well (see Cascade port). ``STATUS.IDLE`` is
set when no block has an open hit or a hit in flight to the block builder, and
the block builder, singles buffer, merge, the cascade unit's FIFOs, window
arrays and delay line are all empty.

The scanner must drive ``sync`` in a fixed clock relation with the channel-0
tags of the lanes. Block-to-block time offsets are then the same after every
accepted sync. Before the first accepted sync after reset, the phase of the
time base against the tags depends on the cycle in which reset ends, so a
block's time can differ by one sample from a run after another reset. Every
rule that depends on the phase (the start and deciding instant of a commit,
drains by the time base, frame boundaries) holds with that phase exactly as
after a sync.

Lane input
----------

A lane receives one sample per cycle. While its block is enabled it expects
``lane_valid`` high and the tags 0, 1, 2, 3 in rotation. The four samples from
tag 0 to tag 3 are one sample instant.

A lane starts *unlocked* when its block is enabled. It locks on the first
cycle with ``lane_valid`` high and tag 0, and that sample starts its first
instant. A locked lane records a *tag error* in any cycle whose
``lane_valid`` is low or whose tag is not the expected one, except in the cycle
whose sample meets the clear of an apply (see Reconfiguration). It then counts
one in ``TAG_ERRORS``, abandons the instant in progress, becomes unlocked and
waits for the next valid tag-0 sample. An open hit is abandoned and counted as
a drain loss. On relocking, the block clears its filter state and settles as
after an apply (see Reconfiguration). Samples of a disabled block and samples
received while unlocked are ignored and counted nowhere. A bad cycle that
carries a valid tag 0 does not relock in that cycle.

Channel chain
-------------

The chain works per channel ``c`` on the instants ``n`` of a lane, counted
from the first instant after the last *clear*. A clear happens at every lock,
which includes the first lock after an enable, and at every apply. Every history value before that instant reads as zero: ``x[k]``,
``y1[k]`` and ``y[k]`` are 0 for ``k`` before the clear. All arithmetic is on
two's complement integers. ``>>>`` is an arithmetic shift right (floor
division by a power of two), and ``sat_HW(v)`` clamps ``v`` to
``[-2^(HW-1), 2^(HW-1) - 1]``.

Ingress
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Step
     - Rule
   * - raw code
     - ``r`` unsigned, SW bits
   * - overrange
     - ``r == 0`` or ``r == 2^SW - 1``; each such sample of a completed
       instant counts one in ``OVERRANGE``
   * - pedestal
     - ``s = r - PEDESTAL_c``, signed SW + 1 bits, with the low SW bits of
       ``PEDESTAL_c``
   * - gain
     - ``x = (s * GAIN_c + 2^13) >>> 14``, ``GAIN_c`` unsigned with 1.0 =
       16384; ``|x| < 2^(SW+2)`` always, so no saturation

Stuck-channel detection compares each raw code with the channel's previous
raw code. A run counter (16 bits, saturating) counts consecutive instants with
an unchanged code and restarts at 0 when the code changes or on a clear. The
channel is *stuck* while ``STUCK_LIMIT`` is not 0 and the run counter is at or
above ``STUCK_LIMIT``. Each entry into the stuck state counts one in
``STUCK_EVENTS``. A stuck channel never qualifies for a hit, and
``BLK_STATUS`` shows it.

Only completed instants take part, as for ``OVERRANGE``. An instant that a
tag error abandons, or that a clear cuts, advances no run counter, changes no
stuck state and counts no entry, also for the channels whose samples came
before the error. The run counters keep their values and ``BLK_STATUS`` keeps
showing the stuck channels of the last completed instant until the next
clear. That clear (the relock after the tag error, or the apply) restarts
every run counter at 0 and ends the stuck state of every channel, so the
stuck channels read 0 from the clear until a channel reaches ``STUCK_LIMIT``
again. For example, with ``STUCK_LIMIT`` 12 and channel 1 holding its code
from the clear at instant 0, channel 1 enters the stuck state in instant 12.
A tag error in slot 2 of instant 12 leaves ``STUCK_EVENTS`` as it was and
channel 1 not stuck, and channel 1 then enters the stuck state in instant 12
after the relock, counting one there. A tag error in instant 13 instead leaves
the entry counted and channel 1 shown stuck until the relock.

Moving-window deconvolution
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The first stage is the moving-window deconvolution of *Signal analysis for
the PANDA EMC*, section 5.3 (The feature-extraction algorithm), with window
``m1`` and the per-channel fraction ``INV_TAU1_c`` (unsigned, 1/tau in units
of 2^-16)::

   S1[n]  = x[n-1] + x[n-2] + ... + x[n-m1]          (running sum, exact)
   y1[n]  = sat_HW( x[n] - x[n-m1] + ((S1[n] * INV_TAU1_c + 2^15) >>> 16) )

In double mode (``BLK_CTRL.DOUBLE``) a second stage with ``m2`` and
``INV_TAU2_c`` works on ``y1`` the same way::

   S2[n]  = y1[n-1] + ... + y1[n-m2]
   y[n]   = sat_HW( y1[n] - y1[n-m2] + ((S2[n] * INV_TAU2_c + 2^15) >>> 16) )

In single mode ``y[n] = y1[n]``. ``m`` below means ``m1`` in single mode and
``m1 + m2`` in double mode. ``m1`` and ``m2`` are 2 to 32.

Trapezoid and CFT
^^^^^^^^^^^^^^^^^

::

   T[n] = y[n] + y[n-1] + ... + y[n-L+1]                 (exact, L = 2 to 32)
   C[n] = 256 * y[n-d] - K * y[n]                        (exact, d = 1 to 8)

``T`` is the undivided moving average, so energies scale with L and the
per-crystal gain normalises them. ``K`` is the 8-bit CFT fraction (k = K/256,
about 102 for 40%).

Arrival detection
^^^^^^^^^^^^^^^^^

The block has one leading-edge detector. It works on the first deconvolution
step of each channel, summed over the block and over two instants::

   D_c[n] = x_c[n] - x_c[n-1] + ((x_c[n-1] * INV_TAU1_c + 2^15) >>> 16)
   A[n]   = D_0[n] + D_1[n] + D_2[n] + D_3[n]
          + D_0[n-1] + D_1[n-1] + D_2[n-1] + D_3[n-1]

There is an *arrival* at instant ``n`` when ``A[n] >= ARRIVAL_THRESH`` and
``A[n-1] < ARRIVAL_THRESH``. The threshold is unsigned and the comparisons
signed. ``D_c`` and ``A`` are exact. Before the clear, ``x_c`` reads as 0 as
everywhere else, and ``A`` before the first instant after the clear is 0.

``D_c`` removes the exponential tail of a pulse, so ``A`` is a short
unipolar pulse at each leading edge and carries nothing from the end of an
earlier response. We do not detect on ``y`` for that reason. The end of the
MWD window, ``m`` instants after a large pulse, subtracts that pulse's step
from ``y`` and would cancel the edge of a second pulse that starts there.
``A`` also has no term of the second MWD, so the negative lobe of a
double-MWD response cannot give a second arrival and no condition on ``y``
is needed.

Two pulses on one block are resolved when they are at least R = 8 instants
apart, for pulses with a rise time constant of up to one sample and
amplitudes above the threshold. Closer pulses may give one arrival, which is
the physical pulse-pair limit of the detector and is not counted anywhere.
The testbench generator never places two pulses on one block closer than R,
except on the flooded block of the isolation test, which at 20 M triggers/s
must pack pulses 4 instants apart. That block's own counts are then not
exact, and the test compares only the other blocks.

Hit formation
^^^^^^^^^^^^^

Each block has one state: disabled, unlocked, idle, busy, drain or settle.
Every arrival of an enabled, locked block while ``CTRL.RUN`` is set has
exactly one outcome, taken in this order:

#. busy: a *pile-up arrival*. It counts one in ``PILEUP`` and marks the open
   hit as piled up.
#. drain or settle: a *drain loss*, counted in ``DRAIN_LOSS``.
#. idle with the protection interval running: a pile-up arrival, counted in
   ``PILEUP``. No hit is open, so nothing else changes.
#. otherwise the arrival *opens a hit* at instant ``a = n`` and the block
   becomes busy.

An instant belongs to the run when ``CTRL.RUN`` is set in the cycle in which
its channel-3 sample is received. Arrivals at instants outside the run have no
outcome and are not counted. A
hit that is open when the run bit clears completes normally.

The protection interval restarts at every arrival, whatever its outcome and
whether or not ``CTRL.RUN`` is set. A clear does not end it. It runs for the ``m + d`` instants after
the arrival, with ``m`` and ``d`` of the settings that decided the arrival. An arrival at ``n`` is therefore protected when an earlier
arrival happened at ``n'`` with ``n - n' <= m + d``. We added it because a
pulse late in one hit's busy time still has an MWD response when the next hit
opens, and without it that hit would carry both energies unflagged.

A hit opened at ``a`` keeps the block busy at instants ``a + 1`` to
``a + Heff - 1``. The block is idle again at ``a + Heff``, where the effective
hold-off is::

   Heff = min(192, max(24, H, G + L + 1, m + d + 1))

with ``H`` from ``HOLDOFF`` and ``G`` the protection gap. It is computed from
the active configuration at every apply. With the legal ranges, only ``H`` can
reach the 192 limit.

Energy pick
^^^^^^^^^^^

The energy of channel ``c`` is picked at ``p = a + G + L``::

   E_c = T_c[p] - BASE_c

where ``BASE_c`` is the channel's baseline at instant ``p``. ``E_c`` is exact
in SW + 10 signed bits.

Baseline
^^^^^^^^

The baseline is the mean trapezoid value of hit-free windows. Windows are ``L``
instants long and follow each other without gaps, starting at the first
instant after the settle fill (see Reconfiguration). An instant is *quiet*
when the block is idle or in the baseline phase of settle, there is no arrival
at that instant, the protection interval is not running, and no channel has
``y_c[n] >= THRESH_c``, where ``THRESH_c`` is a two's complement number. A
window is *good* when all of its own instants and all instants of the
following window (the guard) are quiet. The value of a window
is ``T_c`` at its last instant, which is the sum of ``y_c`` over the window.

At the end of each guard window whose predecessor is good, the value of the
predecessor is added to the channel's accumulator and the window count goes up
by one. When the count reaches ``2^B`` (``B`` from ``BASELINE``, 0 to 7),
``BASE_c = ACC_c >>> B`` for every channel at once, in time for the next
instant, and the accumulators and count restart. ``BASE_c`` is 0 after a clear.

CFT timing
^^^^^^^^^^

Channel ``c`` *qualifies* for the hit at ``a`` when it is not stuck and
``y_c[n] >= THRESH_c`` for at least one ``n`` from ``a`` to ``a + d + 3``. Its
crossing is the first instant ``n`` in that range with ``C_c[n-1] < 0`` and
``C_c[n] >= 0``. The fraction is found with a six-step restoring division::

   q = floor(64 * C_c[n] / (C_c[n] - C_c[n-1]))         (0 to 63)
   t_c = 64 * TS(n) - q                                  (1/64 sample)

The timing channel ``c*`` is the qualified channel with the largest ``E_c``,
the lowest channel on a tie. A hit with no qualified channel, or whose timing
channel has no crossing in the range, is dropped when it leaves the lane and
counted in ``NO_TIME``.

The walk correction is a table of 32 signed 8-bit entries per block in 1/64
sample, indexed by the amplitude bin of the timing channel::

   bin  = 0                              when E_c* <= 0
        = min(31, E_c* >>> WALK_SHIFT)   otherwise
   t_hit = t_c* + WALK[bin]

With ``BLK_CTRL.BYPASS`` set the walk entry is taken as 0.

Pile-up classes
^^^^^^^^^^^^^^^

A hit leaves the lane when instant ``a + Heff`` completes. A tag error before
that abandons it. A hit marked as piled up is dropped
when ``BLK_CTRL.REJECT`` is set, and its own arrival is counted once more in
``PILEUP``. A hit that is both rejected and without a time counts in
``PILEUP`` only. Otherwise it continues with the pile-up flag set. The overrange
flag is set when any sample of the block from ``a`` to ``p`` was overrange,
and the stuck flag when any channel was stuck at ``a``.

Block builder
-------------

The block builder takes each hit, in the order of arrival per block, and
makes one single. Between two accepted syncs, singles of one block leave it in
strictly increasing time. A sync can load an earlier count, but it is accepted
only while the chip is idle with ``CTRL.RUN`` clear, so no single is in flight
across it.

Energy sum and position
^^^^^^^^^^^^^^^^^^^^^^^

``S = E_0 + E_1 + E_2 + E_3``. A hit with ``S <= 0`` is dropped and counted in
``INVALID_ENERGY``. Otherwise the Anger position uses a reciprocal of ``S``
from a seed table and one Newton-Raphson step. The channels sit as 0 at
(-x, -y), 1 at (+x, -y), 2 at (-x, +y) and 3 at (+x, +y)::

   p    = index of the leading one of S
   M    = S >> (p - 15)   when p >= 15,   S << (15 - p) otherwise   (2^15 <= M < 2^16)
   i    = M[14:8]
   r0   = SEED[i] = floor(2^31 / (32768 + 256*i + 128) + 1/2)
   e    = 2^32 - M * r0
   r1   = min(65535, (r0 * (e >> 15)) >> 16)
   Nx   = (E_1 + E_3) - (E_0 + E_2)
   Ny   = (E_2 + E_3) - (E_0 + E_1)
   Nx'  = clamp(Nx >>> (p - 15) when p >= 15, Nx << (15 - p) otherwise; -65536, 65535)
   X    = clamp(32 + ((Nx' * r1) >>> 26); 0, 63)

``Y`` follows from ``Ny`` the same way. ``X`` and ``Y`` are the raw position
fields of the single.

Position and calibration tables
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The crystal is ``POSITION_b[64*Y + X]`` (8 bits). The calibration word
``CALIBRATION_b[crystal]`` holds the energy gain in bits 15:0 (1.0 = 16384),
the signed fine time offset in 1/64 sample in bits 23:16 and the crystal
enable in bit 24. A hit whose crystal is disabled is dropped and counted in
``DISABLED_CRYSTAL``. With ``BLK_CTRL.BYPASS`` set, no table is read: the
crystal is ``16*(Y >> 2) + (X >> 2)``, the gain is 16384, the offset 0 and
every crystal is enabled.

::

   energy = min(65535, (S * gain + 2^(13 + ES)) >> (14 + ES))
   time   = t_hit + sext(COARSE_OFFSET_b) + sext(fine offset)      (mod 2^54)

``ES`` is ``ENERGY_SHIFT``. The walk entries and fine offsets must stay within
plus or minus 128/64 sample and the coarse offset is a signed 10-bit value in
1/64 sample (plus or minus 8 samples). Together with the 24-instant minimum
hold-off and the 11-instant crossing range, these bounds keep every block's
singles in strictly increasing time between two accepted syncs.

Admission and the singles buffer
--------------------------------

Token bucket
^^^^^^^^^^^^

Each block has a token bucket with a rate ``R_b`` in tokens per sample (unsigned
fraction of 2^16) and a depth ``D_b`` of up to 255 tokens. A depth of 0 turns
admission control off for that block. The bucket level is kept in units of
2^-16 token and is full after a clear of the block and after reset. The
refill is computed from the singles' own times, so it does not depend on
pipeline timing. For a single with sample count ``t`` and the block's previous
single (admitted or not) at ``t'``::

   elapsed = min(2^20 - 1, t - t')            (0 for the first single after a clear)
   level   = min(D_b * 2^16, level + R_b * elapsed)
   admit when level >= 2^16, then level = level - 2^16

A single without a token is dropped and counted in ``ADMISSION_DROP``.
``t - t'`` is taken as an unsigned 48-bit difference. Every single that
reaches admission updates ``t'`` and the level, whatever its outcome. The
checks are made in this order: token, late rule, buffer space. The first that
fails decides the single's one counter.

A relock after a tag error is a clear. A single whose hit left the lane before
the tag error is admitted against the level before that clear, and every
single of a later hit against the level after it.

Buffer entries
^^^^^^^^^^^^^^

An admitted single takes one of the ``MERGE_DEPTH`` entries of the shared
buffer. Block ``b`` holds ``occ_b`` entries. The shared pool is
``MERGE_DEPTH - sum(RESERVED_b)``, and ``shared`` is the number of entries
charged to the pool. The single is written when a free entry is left and
either ``occ_b < RESERVED_b``, which charges the entry to the block's
reservation, or ``occ_b < CAP_b`` and ``shared`` is below the pool, which
charges it to the pool. Otherwise it is dropped and counted in
``BUFFER_FULL_DROP``. An entry keeps its charge until the merge releases it,
that is until the coincidence unit takes the single, and a release of one of
block ``b``'s entries frees a pool charge of ``b`` while ``b`` has one.
Singles that the merge has taken out of the buffer but not yet released still
hold their charges and count in ``occ_b``. A release in cycle ``c`` frees its
charge for singles that reach the buffer in cycle ``c + 2`` or later. Software must keep the sum of reservations at or below
``MERGE_DEPTH``.

While the reservations do not change, every block holds at most
``RESERVED_b`` entries charged to its reservation and ``shared`` stays within
the pool, so a block that stays below its reservation always finds a free
entry and is never refused, whatever the other blocks do. Which of a block's
singles are refused once it exceeds its reservation depends on release
timing, so the reference model predicts the sum of that block's accepted and
buffer-full counts, not the split.

An apply that changes ``RESERVED_b`` while entries are held suspends that
guarantee, because charges are not moved. After a lower reservation the block
can hold more reservation charges than its new reservation, and after a higher
one the pool charges can exceed the smaller pool. The pool itself follows a
reservation change two cycles after the apply. The guarantee holds again for
every block once all entries held at the apply, and those written in the two
cycles after it, have been released. For example, with ``MERGE_DEPTH`` 8, a
block that holds 5 entries under a reservation of 6 and drops to 2 keeps 5
reservation charges. A block without a reservation can then take 3 of the 4
pool entries, which fills the buffer, and a third block below its reservation
of 2 is refused until the first block's entries are released.

Late rule
^^^^^^^^^

The merge horizon is ``W = now - 256``, where ``now`` is the time base count.
A single whose sample count is below ``W`` when it reaches the buffer is *late*:
it is dropped and counted in ``LATE_DROP``. A single is *accepted* when it is
written into the buffer, and ``ACCEPTED`` counts it. With legal settings no
single is ever late, because the longest path from a single's time to the
buffer is within the budget given in the design document.

Merge
^^^^^

The merge releases buffered singles in order of (time, block index), lowest
first, one at a time. A single is released once its sample count is below the
horizon ``W``. Between two accepted syncs the merged stream therefore never
decreases in time, and among equal times lower blocks come first. With every
block's stream in increasing time and the late rule, no single that reaches the
buffer later can belong before one already released.

Along with the singles, the merge reports its *progress* ``P``, a time such
that every single with a time at or below ``P`` has been released or dropped,
and every later single will have a time above ``P``.

Released singles of a block whose ``BLK_CTRL.SINGLES`` is set go to the
singles list of the egress when ``CTRL.SINGLES`` is set as well. The singles
list never stalls the merge. A full per-block singles-list queue drops the
entry and counts it in ``SINGLES_LIST_DROP``. Every released single also goes
to the coincidence unit, which may stall the merge.

Coincidences
------------

Prompt window
^^^^^^^^^^^^^

For singles ``A`` and ``B``, ``A`` before ``B`` in merged order, the pair is a
*candidate* when all of these hold:

* ``0 <= t(B) - t(A) <= WINDOW`` (``WINDOW`` in 1/64 sample, 0 to 255),
* the blocks differ,
* the block-pair map allows the pair: bit ``j`` of ``PAIR_MAP_i`` and bit
  ``i`` of ``PAIR_MAP_j`` are both set,
* both energies lie in ``[ENERGY_LOW, ENERGY_HIGH]``.

A single's *partners* are the singles it forms candidates with, before or
after it. The policy (``COINC_POLICY``) decides which candidates are reported:

.. list-table::
   :header-rows: 1

   * - Policy
     - A candidate pair is reported when
   * - all pairs (0)
     - always
   * - kill all (1)
     - each of the two singles has exactly one partner
   * - highest energy (2)
     - each is the other's highest-energy partner; on equal energy the
       earlier single in merged order wins

A candidate that is not reported counts one in ``KILLED_MULTIPLES``. Under
all pairs a third single never changes whether a pair is reported. Under kill
all and highest energy, every single in the window takes part, including those
of a block that is flooding.

A pair is decided once the progress passes ``t(B) + WINDOW``. Prompt records
come out in merged order of ``B``, and for one ``B`` in merged order of ``A``.
The record's time difference is ``t(B) - t(A)``, from 0 to ``WINDOW``.

Delayed window
^^^^^^^^^^^^^^

Every released single is also copied into a delay line with the time
``t + DELAY`` (``DELAY`` in samples, at most 1,024 and above ``2*WINDOW`` in
the same units). A copy leaves the delay line once the progress passes its
time and joins the originals in a two-way merge by time, the original first on
equal times. The delayed processor runs the same candidate rules and policy on
this stream, with one change: a pair is only formed between a copy and an
original, and partners are counted the same way. For a reported pair, ``A`` is
the single whose copy was delayed and ``B`` the original, and the time
difference is ``t(B) - t(A) - 64*DELAY``, from ``-WINDOW`` to ``WINDOW``. The
time of ``A`` in the record is its original time. A delayed pair is reported
only when the block of ``A`` is below the block of ``B``. That keeps the delayed window as wide as the prompt window (2 x
``WINDOW`` per block pair), so subtraction of delayed from prompt counts
removes randoms without removing true coincidences. Delayed records come out in
merged order of the later of the two, then of the earlier. Pairs left out by
the block order are not counted anywhere. With the prompt or delayed enable
of ``COINC_POLICY`` clear, that window reports and counts nothing.

The delay line holds up to 256 copies. A single ``S`` is copied when its
original leaves the two-way merge for the delayed processor, not when it
reaches the coincidence unit. The merge sends a copy ahead of an original only
when the copy's time is earlier, so by then every copy with a time before
``t(S)`` has left the line. The line then holds exactly the copies with a time
of ``t(S)`` or later, and a copy at ``t(S)`` itself counts as held. When 256
copies are held, ``S`` is not copied and counts one in ``DELAY_LINE_DROPS``.
Otherwise ``S`` is copied. Which singles are dropped therefore depends only
on the merged stream, not on stalls or on the progress. For example, take a
full line whose oldest copies are at ``t - 1``, ``t`` and ``t + 1`` (in 1/64
sample), and two singles at ``t``. The copy at ``t - 1`` leaves ahead of the
first single, which then finds 255 copies and is copied. The second single
finds 256, the one at ``t`` among them, and is dropped. The delay line
overflows only when more than 256 singles fall within ``DELAY`` samples, which
at a delay of 1,024 samples needs more than 28 M singles/s.

Each window array holds one alive single per block and input stream, so the
delayed processor keeps originals and copies apart. A single is alive until
the progress passes its time plus ``2*WINDOW``, when every pair it can be part
of is decided. A single that
finds its block's entry still alive, that is a single of the block that entered
the array at most ``2*WINDOW`` earlier, counts one in ``WINDOW_OVERFLOWS`` and
takes part in no pair. Each refusal counts, so a single can count up to three
times with both windows on. A single outside the energy window does not enter the
array, so it neither takes its block's entry nor counts an overflow. An overflow needs two
singles of one block at most ``2*WINDOW`` (510/64 sample) apart. Their
arrivals are at least 24 instants apart, and the walk and fine offsets at
their limits bring the two times at most 510/64 sample closer, so their
crossings must move by more than 8 instants against their arrivals. A
crossing at ``n`` needs ``y[n - d] > 0``, which a lone pulse gives no earlier
than 2 instants before its arrival, and the search ends at ``a + d + 3``, so
lone pulses never overflow a window. A pulse below the arrival threshold that
comes shortly before a larger one raises ``y`` ahead of it and can move that
pulse's crossing back to its arrival instant, which lets a window overflow
with legal settings.

The coincidence unit never drops a record. A full prompt or delayed queue
stalls it, and through it the merge. The stall reaches the merge after the
coincidence unit has taken a few more singles into its pipeline, and how many
is free for verification.

Egress
------

The egress sends packets on ``m_axis``. Every packet starts with a header beat
and ends with ``tlast``. Packets are never interleaved. ``tvalid`` and
``tdata`` are held until ``tready``. Between packets there is no idle beat
while ``tready`` is high and a packet is waiting.

Classes and scheduling
^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Class
     - Queue
     - Packet
   * - prompt
     - 64 records
     - 3 beats
   * - delayed
     - 64 records
     - 3 beats
   * - singles list
     - 8 singles per block
     - 2 beats
   * - snapshot
     - packet buffer per block
     - 1 + words

Frame marks go first at the next packet boundary. Then a coincidence class
whose queue holds at least ``HIGH_WATER`` records goes ahead of the singles
list and snapshots, so coincidences are never displaced by lower classes.
Otherwise a deficit round robin visits the four classes in the order above.
A visited class with a packet adds its quantum (``QUANTUM_*``, beats) to its
deficit and sends packets while the deficit covers the next packet's length.
A class found empty has its deficit cleared. A class quantum of 0 counts as
1, and so does a block weight of 0 in the two rules below.

Inside the singles list the blocks take turns in cycles of rounds. Round
``r`` visits, in index order, every block whose weight is at least ``r``, and
a visit takes one single. The egress takes a single whenever its choice queue
has room and any block has one waiting, and it takes it from the first visit,
counted on from the last take, whose block has a single waiting at that
moment. After the last visit of round ``r`` that can take, the next round is
``r + 1`` if a block with a waiting single has a weight above ``r``, and round
1 otherwise. A reset starts the rotation at block 0 of round 1. For example, with weights 1, 3 and 2 on blocks 0, 1 and 2 and
every queue backlogged, the blocks are served 0, 1, 2, 1, 2, 1, 0, 1, 2 and so
on. A backlogged block of weight ``w`` therefore receives ``w`` singles in
every cycle of rounds. While a block has a single waiting, the other blocks
are given at most the sum of their weights in singles before it is served.

Inside the snapshot class a deficit round robin serves the blocks in rounds
with the quantum ``8 * weight`` beats. At the start of a round every block
with a snapshot waiting or being sent adds its quantum to its deficit. A block whose
deficit covers its next packet (1 + words beats) sends it and its deficit
drops by the length. Such blocks are served in index order from the block
served last. A block has one packet at a time between the scheduler and its
packet buffer, so a block whose packet is still being sent is passed over
until it shows the next one. A round ends when no block can send and no block
that is still sending holds 33 beats of deficit or more. A block with no
snapshot waiting has its deficit cleared. A backlogged block of weight ``w``
therefore receives ``8 * w`` beats in every round, within one packet.

These rules pick each packet when the egress decides it, which can be several
packets before it starts on ``m_axis``. After a stall the packets decided
before a frame mark or a coincidence class reached the rules leave first, so a
few lower-class packets can still come ahead of them on the port. The order of
packets between classes, frame marks included, is therefore free for
verification, while the order within a class and within one block of the
singles list is exact.

Quanta and the per-block ``WEIGHT`` registers are shadowed and take effect
at the next frame boundary, or at once while ``CTRL.RUN`` is clear. They do
not wait for a block commit.

Packet formats
^^^^^^^^^^^^^^

Every header beat has the type in bits 63:60, the length of the packet in
beats (header included) in bits 59:52 and a block index in bits 51:47, or the
two six-bit global blocks of a coincidence in bits 51:40. Reserved bits are 0.

Single (type 0, 2 beats):

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 51:47
     - block
   * - 0
     - 46:39
     - crystal
   * - 0
     - 38:33
     - X
   * - 0
     - 32:27
     - Y
   * - 0
     - 26:23
     - flags: bit 23 pile-up, 24 overrange, 25 stuck, 26 reserved
   * - 0
     - 15:0
     - energy
   * - 1
     - 53:0
     - time

Prompt coincidence (type 1) and delayed coincidence (type 2), 3 beats:

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 51:46
     - global block of A (see Cascade port)
   * - 0
     - 45:40
     - global block of B
   * - 0
     - 39:24
     - time difference, signed, 1/64 sample
   * - 1
     - 63:56
     - crystal of A
   * - 1
     - 53:0
     - time of A
   * - 2
     - 63:48
     - energy of A
   * - 2
     - 47:32
     - energy of B
   * - 2
     - 31:24
     - crystal of B
   * - 2
     - 23:20
     - flags of A
   * - 2
     - 19:16
     - flags of B

Snapshot (type 3, 1 + words beats): the header carries the pre-trigger word
count in bits 46:41 and bits 39:0 of ``TS(a)``. Each following beat is one
sample instant, channel 0 in bits 15:0 up to channel 3 in bits 63:48, raw
codes zero-extended.

Frame mark (type 4, 2 + 2 x ``NUM_BLOCKS`` beats): the header carries the frame
number in bits 31:0 and block field 0. Beat 1 holds the boundary time in bits
53:0 (the count at the boundary with fraction 0). Then for each block ``b``
in order, beat ``2 + 2b`` holds ``ACCEPTED`` in bits 31:0 and ``PILEUP`` in
63:32, and beat ``3 + 2b`` holds ``LOSS`` in 31:0 and ``DEAD_TIME`` in 63:32,
all as they stood at the boundary.

Frames
^^^^^^

Frame boundaries fall on time base steps. A step is a cycle with phase 0
whose previous cycle had phase 3, and in it the count takes its new value. A
step *counts* for frames when ``CTRL.RUN`` is set and ``FRAME_PERIOD`` is not
0 in the cycle before the step, which is the last cycle of the instant. When
the write that sets the run bit completes in cycle ``W``, the bit is set from
cycle ``W + 1``, so the first step that can count is the first step after
cycle ``W + 1``.

The frame count restarts at 0 when the run bit goes from clear to set. Each
counted step adds one to it. A counted step that brings the count to
``FRAME_PERIOD`` or above is a *frame boundary* and restarts the count at 0.
A step that does not count leaves the count as it is. While ``FRAME_PERIOD``
is 0 the count therefore waits, and a lower ``FRAME_PERIOD`` written during a
run makes the next counted step a boundary when the count has already reached
the new value. Clearing the run bit stops the count, and setting it again
starts a new run.

The first boundary of a run carries frame number 0 and every later one the
next number. ``FRAME_NUMBER`` reads 0 from the start of a run until its first
boundary, and from the cycle of each boundary step on it shows that
boundary's number. The boundary time of the mark is the count that the
boundary step loads, with fraction 0. A sync is accepted only while the run
bit is clear, so it never moves the count inside a run. A sync accepted in
cycle ``W`` itself loads the count shown in cycle ``W + 1``.

With ``k0`` the count in cycle ``W + 1`` and ``FRAME_PERIOD`` = ``P`` held
through the run, boundary ``j`` of the run (from 0) falls on the step to
``k0 + (j + 1) * P`` (mod 2^48) and carries that count as its time. For
example, take ``P`` = 100 and a run write that completes in a cycle with count
1000 and phase 1. Cycle ``W + 1`` shows count 1000 in phase 2, so ``k0`` is
1000 and the step to 1001 is the first that counts. Frame 0 falls on the step
to 1100, and beat 1 of its mark holds 1100 x 64 = 70,400 (0x11300). Had the
write completed in phase 3 with count 1000, cycle ``W + 1`` would have been
the step to 1001, which does not count, and frame 0 would fall on the step to
1101.

Each boundary queues one frame mark. At most two marks are held, the one the
egress is sending and one waiting behind it. A boundary that finds a mark
waiting replaces that mark's number, time and counts, so frame numbers in the
stream can skip while the link is stalled for longer than a frame.

Snapshots
^^^^^^^^^

Each lane writes the raw codes of every instant into a 256-instant ring,
long enough to hold ``a - PRE`` until the hit leaves the lane at
``a + Heff``. A hit
that leaves the lane (after pile-up and no-time decisions), with
``BLK_CTRL.SNAPSHOT`` and ``CTRL.SNAPSHOT`` set, steps the block's prescale
counter, which restarts at a clear. Hits number ``PRESCALE``,
``2*PRESCALE`` and so on (every hit when it is 0 or 1) take a
snapshot of instants ``a - PRE`` to ``a + POST - 1`` (``PRE + POST`` from 1 to
32). The words are copied from the ring into the block's snapshot packet
buffer of 256 words, which the ring keeps recording into while the egress
reads. At most 16 snapshots wait per block. A snapshot that does not fit in the free
space of the packet buffer, or finds 16 waiting, is dropped and counted in
``SNAPSHOT_DROP``. Snapshots already in the packet buffer survive an apply and
a tag error. A snapshot never mixes instants from
before and after a clear. If the ring was cleared within ``PRE`` instants
before ``a``, or a clear comes before ``a + POST``, the snapshot is dropped and
counted as well.

Cascade port
------------

Two chips on one ring controller board form one ring of ``2*NUM_BLOCKS``
detector blocks. Each chip sends every single its merge releases to the other
chip and receives the other chip's singles. A two-way *ring merge* puts the
local and the remote singles into one stream in ring order, and the
coincidence unit runs on that stream. Both chips therefore see every pair of
the ring, and each reports only the pairs whose single ``A`` is its own, so the
two output links together carry every qualifying pair once.

The port needs no new clock. Both chips take the board's reference clock and
the scanner sync, and their time bases agree once both have taken the same
sync. Everything below runs on ``clk``, and times follow section Time: 54 bits
in 1/64 sample, compared on their difference modulo 2^54. A *unit* below is one LSB of such a time.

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
therefore come first. While ENABLE is clear the position is taken as 0, so
the global block of a chip run alone is its local block.

The port is part of every build. Prompt and delayed records always carry
global blocks in six bits (see Packet formats), and a chip with
ENABLE clear behaves as the single chip of release 1.0 in every other field.
The singles list, snapshots, frame marks and per-block registers stay local
and carry local blocks.

Ports
^^^^^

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
beat. ``m_casc_tvalid`` and ``s_casc_tready`` are low while reset is asserted
and in the first cycle after reset.

Cascade registers
^^^^^^^^^^^^^^^^^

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

A write of ``CASC_SLACK`` whose bits 7:0 lie below 48 completes with
``pslverr`` and changes nothing. Bits above the field are ignored, as for
``COINC_DELAY``. ``CASC_PAIR_MAP_i`` exists for ``i`` below
``2*NUM_BLOCKS``, and while ENABLE is set it replaces ``PAIR_MAP_i``. Every
counter is 32 bits and wraps, like the other counters. SPLIT and PEER_IDLE are
described under Split time bases, and TIMEOUT is set while the used remote
progress comes from the time-out.

Cascade packets
^^^^^^^^^^^^^^^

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
     - START, see Send side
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
the same CRC over the read values of ``BUILD``, ``SYNC_VALUE_LO``,
``SYNC_VALUE_HI``, ``COINC_WINDOW``, ``COINC_DELAY``, ``COINC_POLICY``,
``ENERGY_WINDOW``, ``ENERGY_SHIFT``, ``CASC_SLACK`` and the
``CASC_PAIR_MAP_i`` words of ``i`` below ``2*NUM_BLOCKS``, in address order,
each 32-bit word bit 31 first.

The digest is computed one word per cycle. After reset and after every write
to one of these registers it takes ``11 + 4*NUM_BLOCKS`` cycles to settle,
and until then progress packets carry the previous value (0 after reset), so
the peer may set SPLIT until the next packet. ``SYNC_VALUE`` is in the digest
because a chip that loads another count at the next sync splits the ring.
Software therefore writes it on both chips while ``CTRL.RUN`` is clear, since
during a run a difference between the two chips sets SPLIT on both until they
agree.

Send side
^^^^^^^^^

Every single the merge releases takes the next sequence number, counts one in
``CASC_TX_SINGLES`` and is offered to the send FIFO (16 singles). A single that
finds the send FIFO full is not sent and counts one in ``CASC_TX_DROP``, but
its number is used all the same. The receiver then sees the gap in the numbers
and treats the dropped single like one lost on the link. Numbers start at 0
when ENABLE is set and wrap at 2^16. The merge never waits for the send side.

A progress packet goes out every 64 cycles, at the first packet boundary after
the period ends, so it can pass singles that wait in the send FIFO. Its
progress is the lowest of the merge progress ``P``, the time of the send FIFO
head less one unit while the FIFO holds a single, and ``64*(now - 257) - 1``,
one sample below the local horizon. ``P`` runs ahead of the horizon whenever
every block shows a waiting single, and the peer's split check would take such
a progress for a time base ahead of its own. No single released later lies at
or below the capped value, because ``P`` bounds the singles waiting in the
merge and a single that arrives later lies above the horizon. The ring merge
of the sending chip uses ``P`` itself. Its sequence number is that of the send FIFO head, or the next number to be given
when the FIFO is empty. Every single that follows a progress packet in the
stream is therefore later than its progress, and the progress never decreases.

When ENABLE is set, and when the sender leaves reset with ENABLE set, the next
packet to start is a progress packet with START set, ahead of any single. After
a reset two such packets go out, because a reset can cut a packet on the link
and the receiver then joins the first packet after it to the cut beats. START
is also set in every progress packet while the sender has numbered no single.
The receiver relies on START to restart its numbers, so a restart whose START
packets are all lost on the link is counted as a run of lost singles. Nothing
is numbered or sent while ENABLE is clear.

Receive side
^^^^^^^^^^^^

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
low while the FIFO is full. The peer's blocks are the global blocks of the
other position. A good single whose block is not one of them is dropped and
counts one in ``CASC_RX_ERROR``, after its number has been taken. While SPLIT
is set the rule of Split time bases comes first, and such a single counts in
``CASC_RX_LOST``. A good progress packet sets the *remote progress*
``Pr`` to its progress when it arrives, even with singles still waiting in the
receive FIFO. Those singles may lie at or below ``Pr``. That is harmless,
because the ring merge uses ``Pr`` only while the receive FIFO is empty and the
late test never compares with it (below).

The receiver also keeps the *stream bound* ``S``: the later of the time of the
last good single and the last ``Pr`` plus one unit. Every remote single still
to come is at or after ``S``.

Reset, setting ENABLE and an accepted sync leave the chip without a remote
progress. They clear ``Pr``, empty the gap table and set ``S`` to
``64*(now - 256)``, the local horizon, taken in the cycle after the sync so
that ``now`` is the loaded count. No single released after a sync lies below
it, so a sync leaves no time-out gap in the span before it, which a long
``DELAY`` would otherwise shift into the new run. The next good progress packet that passes the
split check sets ``Pr`` again. Until then the used remote progress is ``F``
alone.

Ring merge
^^^^^^^^^^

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

The ring progress handed to the coincidence unit is the lower of two bounds,
but never below the ring progress handed over before. The local bound is
``t(L)`` less one unit while the hold FIFO holds a single, and ``P``
otherwise. The remote bound is ``t(R)`` less one unit while the receive FIFO
holds a single, late or not, and ``U`` otherwise. A late head still bounds the
remote side, because the singles behind it can lie between ``F`` and ``Pr``.
The ring progress does not fall back when a late head or a ``P`` that lags a
released single gives a lower bound, so it holds its last value instead. After
reset, the rise of ENABLE and a sync the time base can move back, and the ring
progress is taken as the bounds give it for 15 cycles, and the order of the
ring stream starts again. Between those events the ring stream into the
coincidence unit never decreases in (time, global block), and no single enters
it at or below a ring progress already handed over.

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
^^^^^^^^^^^^^^^^^^^^^^^

A chip's view of the remote stream can lack singles that the other chip has.
Under kill all and highest energy, a missing single can change how a multiple
is decided, so the two chips could report pairs that no single chip would.
Each chip therefore keeps *gaps*, spans of time in which its view of the remote
stream may be incomplete:

Gaps are written into the gap table no later than the ring progress that
could let a candidate across them is handed to the coincidence unit, and a
candidate is tested against the table as it stands when the candidate is
decided. The time-out gap is one entry of the table, whose end follows ``F``
while the time-out lasts and stays where it was when it ends.

* Lost run: a packet that shows missing numbers opens ``[S, H]``, where ``H``
  is the time of the single in that packet, or for a progress packet the top
  of the local horizon with the split margin, ``64*(now - 256 + 4) - 1``. We
  do not end it at that packet's progress, because the progress can lag the
  singles sent before it by a few cycles, and by one unit on equal times.
* Time-out: while ``F`` is above ``Pr`` the span ``[S, F]`` is a gap, and it
  grows with ``F``. It is empty, and no entry is written, while ``S`` is
  above ``F``.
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
gap shifted by ``64*DELAY``. The decision span of a delayed candidate is taken
over the times of its two items in the delayed stream, from the earlier less
``WINDOW`` to the later plus ``WINDOW``. Every pair a chip reports is then one that a
single chip seeing the whole ring would also report.

A withheld candidate still counts as a partner of the singles in it, so
withholding changes no other decision. With ENABLE clear or under all pairs
the gap table is ignored.

A gap can be forgotten once the ring progress has passed its end plus
``64*DELAY + 3*WINDOW``, since every candidate whose span can meet it has been
decided by then. The gap table has four entries. A new gap that finds it full
is merged into the newest entry as the span covering both, which can only
withhold more. The coincidence unit decides a candidate a few cycles after the
ring progress that allows it, so it keeps its own copy of every gap until its
decisions have passed the gap's end plus ``64*DELAY + 3*WINDOW``. A gap
forgotten by the cascade side at that progress is thus still seen by a
candidate decided at it.

Note that a silent or stalled peer makes a time-out gap of everything after
``S``. Under kill all and highest energy the chip then withholds every own
candidate until the peer's progress returns, including pairs of its own blocks,
because a remote single could have been in any of their spans. Under all pairs
the chip's own pairs are exactly those of a run without the stall. A chip run
alone should have ENABLE clear.

Ownership and counters
^^^^^^^^^^^^^^^^^^^^^^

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

Prompt and delayed records carry global blocks (see Packet formats). While
ENABLE is clear every block is local and owned, and the pair map is
``PAIR_MAP_i`` for the chip's own blocks.

Split time bases
^^^^^^^^^^^^^^^^

Each chip checks every good progress packet. SPLIT is set when its progress is
above the top of the local horizon plus a margin of 4 samples,
``64*(now - 256 + 4) - 1``, when its digest differs from the local digest, or
when its ring position equals the local one. The next good progress packet
that passes all three checks clears SPLIT. While SPLIT is set, ``Pr`` is not
updated and every good single is dropped and counts in ``CASC_RX_LOST``. Its
number is still taken, but it neither moves ``S`` nor opens a lost-run gap,
because its time comes from a time base that does not agree with ours. Since
``Pr`` stands still, the time-out gap covers the remote stream. With ENABLE
clear, SPLIT and PEER_IDLE are clear. A sync taken does not clear SPLIT.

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


Registers
---------

The APB port is a 32-bit APB4 slave. Register accesses complete with
``pready`` in the third cycle of the access phase (two wait states). A
``TABLE_DATA`` access waits for a free table cycle and completes within 64
cycles. ``paddr[1:0]`` must be 0. ``pprot`` is ignored.

An access completes with ``pslverr`` and changes nothing when:

* the address is not in the map, or belongs to a block at or above
  ``NUM_BLOCKS``, or ``paddr[1:0]`` is not 0,
* it writes a read-only register,
* it writes with ``pstrb`` other than ``4'b1111``,
* it writes a run-static register while ``CTRL.RUN`` is set or
  ``STATUS.IDLE`` is clear,
* it writes ``COINC_DELAY`` or ``COINC_WINDOW`` so that ``DELAY`` would be 0,
  above 1024, or ``64*DELAY <= 2*WINDOW``,
* it writes ``CASC_SLACK`` with bits 7:0 below 48,
* it reaches ``TABLE_DATA`` with a table, block or index out of range.

Bits outside the listed fields are not stored and read as 0.
``apb_prdata`` is 0 in the cycle in which a write, or any access with
``pslverr``, completes. A write takes effect at the end of the cycle in which
it completes, so the register holds the new value from the next cycle on.

Access kinds: RW read and write, RO read only, SH shadowed (the write goes to
the shadow and a read returns the shadow; the active copy changes at the
block's apply), SF shadowed like SH but applied at the next frame boundary, RS run-static (writable only while run is clear and the chip
is idle), W1S write one to set.

Global registers
^^^^^^^^^^^^^^^^

The cascade registers at 0x200 to 0x228 and 0x400 to 0x5FC are given under
Cascade port. Every other global offset below 0x800 is unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Kind
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4B474C01
     - identification
   * - 0x004
     - BUILD
     - RO
     - build
     - 5:0 ``NUM_BLOCKS``, 12:8 ``SAMPLE_WIDTH``, 25:16 ``MERGE_DEPTH``
   * - 0x008
     - CTRL
     - RW
     - 0
     - 0 RUN, 1 SINGLES (singles list), 2 SNAPSHOT
   * - 0x00C
     - STATUS
     - RO
     - 0x1
     - 0 IDLE, 1 commit pending on any block
   * - 0x010
     - SYNC_VALUE_LO
     - RW
     - 0
     - sync load value, bits 31:0
   * - 0x014
     - SYNC_VALUE_HI
     - RW
     - 0
     - 15:0 sync load value, bits 47:32
   * - 0x018
     - TIME_LO
     - RO
     - 0
     - time base count bits 31:0; a read latches bits 47:32 for TIME_HI
   * - 0x01C
     - TIME_HI
     - RO
     - 0
     - 15:0 latched count bits 47:32
   * - 0x020
     - FRAME_PERIOD
     - RW
     - 0
     - 31:0 sample instants per frame, 0 for no frame marks
   * - 0x024
     - FRAME_NUMBER
     - RO
     - 0
     - number of the last frame boundary
   * - 0x028
     - COMMIT
     - W1S
     - 0
     - bit ``b`` commits block ``b``; a read shows pending commits; bits of
       blocks at or above ``NUM_BLOCKS`` are ignored
   * - 0x030
     - COINC_WINDOW
     - RS
     - 32
     - 7:0 ``WINDOW``, 1/64 sample
   * - 0x034
     - COINC_DELAY
     - RS
     - 256
     - 10:0 ``DELAY``, samples
   * - 0x038
     - COINC_POLICY
     - RS
     - 0x30
     - 1:0 policy (3 acts as 0), 4 prompt enable, 5 delayed enable
   * - 0x03C
     - ENERGY_WINDOW
     - RS
     - 0xFFFF0000
     - 15:0 ``ENERGY_LOW``, 31:16 ``ENERGY_HIGH``
   * - 0x040
     - ENERGY_SHIFT
     - RS
     - 0
     - 3:0 ``ES``
   * - 0x044
     - HIGH_WATER
     - RW
     - 48
     - 6:0 coincidence queue high-water mark, records
   * - 0x050
     - QUANTUM_PROMPT
     - SF
     - 96
     - 15:0 beats
   * - 0x054
     - QUANTUM_DELAYED
     - SF
     - 96
     - 15:0 beats
   * - 0x058
     - QUANTUM_SINGLES
     - SF
     - 64
     - 15:0 beats
   * - 0x05C
     - QUANTUM_SNAPSHOT
     - SF
     - 64
     - 15:0 beats
   * - 0x060
     - TABLE_ADDR
     - RW
     - 0
     - 11:0 index, 20:16 block, 25:24 table (0 walk, 1 position, 2 calibration)
   * - 0x064
     - TABLE_DATA
     - RW
     - none
     - entry at ``TABLE_ADDR``; every access without error then adds one to
       the index, which wraps at 4096
   * - 0x080 + 4i
     - PAIR_MAP_i
     - RS
     - all ones
     - 31:0, bit ``j`` allows blocks ``i`` and ``j`` together
   * - 0x100
     - PROMPTS
     - RO
     - 0
     - prompt records queued
   * - 0x104
     - DELAYED
     - RO
     - 0
     - delayed records queued
   * - 0x108
     - KILLED_MULTIPLES
     - RO
     - 0
     - candidates not reported by the policy, both windows
   * - 0x10C
     - WINDOW_OVERFLOWS
     - RO
     - 0
     - refusals by a window array
   * - 0x110
     - DELAY_LINE_DROPS
     - RO
     - 0
     - singles not copied into the delay line
   * - 0x114
     - SYNCS_IGNORED
     - RO
     - 0
     - sync pulses not accepted

The walk table entry is 8 bits (bits 7:0 of ``TABLE_DATA``, index 0 to 31),
the position entry 8 bits (index 0 to 4095, ``64*Y + X``) and the
calibration entry 25 bits (index 0 to 255). Reads return the entry
zero-extended.

Per-block registers
^^^^^^^^^^^^^^^^^^^

Block ``b`` has its registers at ``0x1000 + 0x100*b``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Kind
     - Reset
     - Fields
   * - 0x00
     - BLK_CTRL
     - SH
     - 0
     - 0 ENABLE, 1 DOUBLE, 2 REJECT, 3 SNAPSHOT, 4 SINGLES, 5 BYPASS
   * - 0x04
     - WINDOWS
     - SH
     - 0x04081010
     - 5:0 ``m1``, 13:8 ``m2``, 21:16 ``L``, 29:24 ``G`` (0 to 63)
   * - 0x08
     - CFT
     - SH
     - 0x00006602
     - 3:0 ``d``, 15:8 ``K``, 20:16 ``WALK_SHIFT``
   * - 0x0C
     - HOLDOFF
     - SH
     - 24
     - 7:0 ``H``
   * - 0x10
     - BASELINE
     - SH
     - 4
     - 2:0 ``B``
   * - 0x14
     - ARRIVAL_THRESH
     - SH
     - 0x00400
     - 19:0, compared with ``A``
   * - 0x18
     - STUCK_LIMIT
     - SH
     - 0
     - 15:0 instants, 0 for off
   * - 0x1C
     - TOKEN
     - SH
     - 0
     - 15:0 rate, 23:16 depth (0 for no limit)
   * - 0x20
     - BUFFER
     - SH
     - see below
     - 7:0 ``RESERVED``, 25:16 ``CAP``
   * - 0x24
     - COARSE_OFFSET
     - RS
     - 0
     - 9:0 signed, 1/64 sample
   * - 0x28
     - SNAPSHOT
     - SH
     - 0x00001004
     - 5:0 ``PRE``, 13:8 ``POST``, 23:16 ``PRESCALE``
   * - 0x2C
     - WEIGHT
     - SF
     - 0x00000101
     - 7:0 singles-list weight, 15:8 snapshot weight
   * - 0x30 + 4c
     - CHANNEL_c
     - SH
     - 0x40000000
     - 15:0 ``PEDESTAL_c``, 31:16 ``GAIN_c``
   * - 0x40 + 4c
     - INV_TAU1_c
     - SH
     - 0
     - 15:0
   * - 0x50 + 4c
     - INV_TAU2_c
     - SH
     - 0
     - 15:0
   * - 0x60 + 4c
     - THRESH_c
     - SH
     - 0x7FFFF
     - 19:0, two's complement, compared signed with ``y_c``
   * - 0x70
     - BLK_STATUS
     - RO
     - 0
     - 2:0 state (0 disabled, 1 idle, 2 busy, 3 drain, 4 settle, 5 unlocked),
       7:4 stuck channels, 8 commit pending, 9 baseline valid

The state field of ``BLK_STATUS`` shows the state of the block's instants. An
instant that a tag error abandons, or that a clear cuts, has no state of its
own and is never shown. The field then goes from the state of the last
instant that completed straight to the state that the loss or the clear gives.
For example, an arrival at ``a`` opens a hit, and a tag error in instant
``a + 1`` abandons the hit as a drain loss. The field goes from idle to
unlocked and never shows busy. A hit lost inside instant ``a + Heff`` shows
busy up to the loss, and a settle whose first idle instant is abandoned shows
settle up to the loss.

``BLK_STATUS`` bit 9 is set by the first baseline update after a clear. Every
clear resets it, which means every lock and every apply, including an apply
that disables the block. A tag error alone leaves it as it is.

The reset value of ``BUFFER`` has ``CAP`` = ``MERGE_DEPTH`` and
``RESERVED`` = ``MERGE_DEPTH / (2*NUM_BLOCKS)``. Window fields outside their legal range are clamped when applied (``m1``,
``m2`` and ``L`` to 2..32, ``d`` to 1..8, ``B`` to 0..7,
``PRE`` to 32, then ``POST`` so that ``PRE + POST`` is at most 32, and
``POST`` to 1 when both are 0).

Per-block counters, 32 bits, read only, wrapping, cleared only by reset:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x80
     - ACCEPTED
     - singles written into the singles buffer
   * - 0x84
     - PILEUP
     - pile-up arrivals, plus rejected hits
   * - 0x88
     - DRAIN_LOSS
     - arrivals in drain or settle, and hits abandoned on a tag error
   * - 0x8C
     - ADMISSION_DROP
     - singles without a token
   * - 0x90
     - BUFFER_FULL_DROP
     - singles refused for space
   * - 0x94
     - LATE_DROP
     - singles older than the horizon
   * - 0x98
     - INVALID_ENERGY
     - hits with an energy sum at or below 0
   * - 0x9C
     - DISABLED_CRYSTAL
     - hits on a disabled crystal
   * - 0xA0
     - NO_TIME
     - hits without a qualified channel or crossing
   * - 0xA4
     - DEAD_TIME
     - instants in busy, drain or settle while run is set
   * - 0xA8
     - TAG_ERRORS
     - losses of lock
   * - 0xAC
     - OVERRANGE
     - overrange samples
   * - 0xB0
     - STUCK_EVENTS
     - entries into the stuck state
   * - 0xB4
     - SINGLES_LIST_DROP
     - singles-list entries refused
   * - 0xB8
     - SNAPSHOT_DROP
     - snapshots refused
   * - 0xBC
     - LOSS
     - sum of the drain, admission, buffer-full, late, invalid-energy,
       disabled-crystal and no-time counts

Accounting
----------

For every block, once the chip is idle::

   injected pulses = ACCEPTED + PILEUP + DRAIN_LOSS + ADMISSION_DROP
                   + BUFFER_FULL_DROP + LATE_DROP + INVALID_ENERGY
                   + DISABLED_CRYSTAL + NO_TIME

provided every injected pulse gives one arrival (amplitude above the arrival
threshold, at least R from its neighbour) while ``CTRL.RUN`` is set. Output
drops are reconciled separately: with the singles list enabled for the block,
``ACCEPTED`` equals the singles-list packets delivered for it plus
``SINGLES_LIST_DROP``. ``TAG_ERRORS``, ``OVERRANGE`` and ``DEAD_TIME`` count
events, samples and instants, not pulses.

Reconfiguration
---------------

Writing 1 to bit ``b`` of ``COMMIT`` marks block ``b`` pending. The commit
*starts* at the first time base step after the cycle in which the write
completes that is a frame boundary, or in whose own cycle ``CTRL.RUN`` is
clear or ``FRAME_PERIOD`` is 0. Below, ``S`` is the cycle of that step, in
which the count takes its new value ``k``.

A locked block takes the commit at instant ``n``, the first of its instants
whose channel-3 sample is received in cycle ``S + 3`` or later. That sample
comes in cycle ``S + 3 + p``, where ``p`` is the phase of the time base in the
cycles that receive the lane's tag-0 samples, before the first accepted sync
as after it. For example, a lane whose tag 0 arrives in phase 1 receives
channel 3 in the step cycles, so the instant whose channel 3 comes in ``S``
itself is not taken and ``n`` is the next one. The commit reaches the lane
while it is at instant ``n - 5``, and the block state of that instant decides
whether it is taken. In idle or busy it is taken, and otherwise it stays pending for the
next start. When the lane locked again after instant ``n - 5``, the commit is
not taken either and stays pending. An idle block then drains at instants ``n`` to ``n + 31``. A busy
block finishes its hit under the old settings and drains at instants
``a + Heff`` to ``a + Heff + 31``. Idle and busy here are the state at
instant ``n`` itself, so a block whose hit was open at ``n - 5`` and ended
before ``n`` drains from ``n``. The apply falls between the last drain
instant and the next one, so the instant after the drain is the first instant
after the clear.

A block that is disabled or unlocked at ``S`` drains by the time base. The
lock at ``S`` is the lock after the sample received in cycle ``S - 1``, so a
lane that locks on a tag-0 sample of cycle ``S`` is unlocked at ``S``, and
that relock belongs to the drain. Its drain covers the 32 steps after ``S``, and the apply happens in cycle
``S + 128``, in which the count takes the value ``k + 32``. Every sample
received from that cycle on is handled with the new settings, so a lane that
the commit enables can lock on a tag-0 sample of that very cycle. For example,
a commit written while ``CTRL.RUN`` is clear and the count is 100 starts at the
step to 101 and applies at the step to 133.

A step here is a cycle with phase 0 whose previous cycle had phase 3. A sync
accepted in phase 3 therefore gives a step, with the count loaded instead of
incremented, and a sync accepted in phase 0, 1 or 2 gives none. When a sync is
accepted during a drain by the time base, the drain still counts 32 steps and
the apply happens in the cycle of the 32nd, which is then no longer ``S + 128``.
An accepted sync never starts a commit, even in phase 3. These rules hold
whatever count the sync loads. For example, a sync accepted in phase 3 with
count 100 and ``SYNC_VALUE`` 101 gives a step to 101 that is seen at the ports
exactly like an ordinary one, yet it starts no commit and counts no dead time.

A locked block that loses its lock after the commit reached it (at instant
``n - 5``) and before its drain began still takes the commit and drains by the
time base. That includes a busy block that was to drain after its hit, and a
tag error inside instant ``a + Heff``. The drain covers the 32 steps after the
later of two cycles: the cycle in which the sample that broke the lock was
received, and ``t0(n) + 3``, where ``t0(n)`` is the cycle in which channel 0
of instant ``n`` is due. The apply happens in the cycle of the 32nd step, and
dead time counts each of the 32 steps while ``CTRL.RUN`` is set. An open hit
is abandoned as a drain loss, as for any tag error.

A relock inside a drain by the time base neither shortens nor lengthens it.
The instants received after the relock are drain instants, and while the lane
stays locked dead time counts them instead of the steps, each instant by its
own run bit. A step counts only when the lane is unlocked at it in the sense
given for ``S``, so a step in the relock cycle counts and later ones do not. A
lock lost again inside the drain leaves the apply in the cycle of the 32nd
step. At that loss the dead time of the drain is raised, where it is lower, to
the number of its steps so far that had ``CTRL.RUN`` set in the cycle before
them, and each later step counts as before. The apply clears the relocked lane
like any other, and its clear meets the sample received in the apply cycle. An
instant whose channel-3 sample is received in the apply cycle or later is cut
by that clear. It is not a drain instant, so an arrival in it has no outcome and it
counts no dead time. For example, a lane whose tag 0 comes one cycle after
each step and that locks again one cycle after the first step of the drain
counts that step and 30 drain instants as dead time while ``CTRL.RUN`` is set,
because the apply cuts its 31st instant.

A commit that disables a block drains and applies like any other. Drain is
longer than the time a hit needs to leave the lane and the block builder, and
a tag error during drain does not shorten it. At the apply the shadow copy
becomes active, the block's filter state, history, baseline, stuck detection
and token bucket are cleared, and the block enters settle.

A drain by instants that began at instant ``D`` (``n`` for an idle block,
``a + Heff`` for a busy one) keeps its apply in cycle ``t0(D) + 126``, two
cycles before channel 0 of instant ``D + 32`` is due, even when the lock is
lost during the drain. A relock before the apply continues the drain, and the
instants received after it whose channel-3 sample comes in cycle
``t0(D) + 127`` or earlier are drain instants. Dead time then counts the drain
instants received, and each step whose cycle is at most ``t0(D) + 124`` and
falls while the lane is unlocked, that is after the cycle of the sample that
broke the lock and up to the cycle of the relock, that cycle included. The
clear of this apply meets the sample received in cycle ``t0(D) + 128``. A lane
that loses its lock in the drain before the apply cycle shows drain in
``BLK_STATUS`` up to that clear, and the drain instants after a relock show
drain as well. From the clear on it shows unlocked until the lane locks again,
unless the sample that meets the clear locks it at once. A lock lost in the
apply cycle or later shows like any other lost lock.

The clear of an apply acts before the lock check of the sample it meets, in
every lane that the apply leaves enabled. An instant still in progress in that
cycle is dropped without an outcome, dead time or tag error. A valid tag 0
locks the lane and starts the first instant after the clear, which is the
first instant of the settle. Any other sample records no tag error either, and
the lane waits unlocked for the next valid tag 0, whose lock starts the
settle. For example, a lane that locked again on a tag 0 of cycle
``t0(D) + 126`` is inside an instant in cycle ``t0(D) + 128``. A valid tag 0
there locks it at once, and a sample with tag 2 leaves it unlocked without a
tag error.

An apply in cycle ``A`` (``t0(D) + 126`` after a drain by instants, the cycle
of the 32nd step after a drain by the time base) takes effect at the end of
that cycle, as a register write does. The active copy takes the shadow as it
stands in cycle ``A``, so a shadow write that completes in cycle ``A - 1`` or
earlier is applied and one that completes in cycle ``A`` or later waits for
the next commit. ``COMMIT``, ``STATUS`` bit 1 and ``BLK_STATUS`` bit 8 show
the commit as pending from the cycle after the ``COMMIT`` write up to cycle
``A``, drain included, and as done from cycle ``A + 1`` on, unless another
``COMMIT`` write has marked the block pending again. A read of any of them
samples the bit in its first access cycle, two cycles before ``pready``. For
example, with ``A`` = 1000 a ``BASELINE`` write that completes in cycle 999 is
applied and one that completes in cycle 1000 is not. A ``COMMIT`` read whose
first access cycle is 1000 completes in cycle 1002 and still shows the bit
set, and one whose first access cycle is 1001 shows it clear.

Settle has a fill phase of ``m + L + d`` instants (with the new settings), then
a baseline phase that ends with the instant of the first baseline update after
the clear. The block is idle from the next instant. Arrivals in drain or settle are drain losses. A relock
after a tag error enters settle the same way, without drain. A commit that
finds the block in drain or settle is kept pending and is taken at the first
start that finds the block idle or busy. Dead time counts every busy, drain
and settle instant while ``CTRL.RUN`` is set, and each of the 32 steps of a
drain by the time base when ``CTRL.RUN`` is set in the cycle before that step,
as for the frame count. The step of an accepted sync therefore never counts
as dead time.

The reference model follows these rules instant by instant but does not
predict ``STATUS.IDLE`` to the cycle, nor the counter values in a frame mark,
nor which singles a block loses to buffer space or a full singles-list queue
once the merge has stalled. Tests check those outcomes by their sums.

Tables are written directly and are not shadowed. They should be written while
the block is disabled. A write while the block runs takes effect between two
lookups: each lookup sees either the old or the new entry.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - APB table write and a lookup of the same table
     - the lookup goes first, and the APB access waits with ``pready`` low
   * - APB read of ``TIME_LO`` or ``FRAME_NUMBER``
     - the value in the cycle the read completes
   * - APB read of a counter or status register and an update near it
     - the value in the first access cycle, two cycles before ``pready``;
       tests compare counters only while the chip is quiet
   * - commit while the block is busy
     - the hit finishes under the old settings, then drain and apply
   * - commit while the block is in drain or settle
     - kept pending, started at the first boundary after settle
   * - two commits before a boundary
     - one apply, with the shadow as it stands in the apply cycle
   * - shadow write during drain
     - taken when it completes before the apply cycle
   * - equal times from two blocks
     - the lower block is released first, and both can pair
   * - equal times of an original and a delayed copy
     - the original goes first
   * - ``sync`` in the cycle an APB write sets ``CTRL.RUN``
     - decided on the run bit before the write, so the sync is accepted when
       the chip is idle
   * - run-static write in the cycle a single enters the lanes' idle check
     - decided on ``STATUS.IDLE`` of the cycle the write completes
   * - frame boundary and a quanta write
     - a write that completes before the boundary cycle is applied at it
   * - arrival and the end of busy at the same instant
     - the block is idle at ``a + Heff``, so the arrival opens a hit
