Control unit and top level
--------------------------

``kgl_ctrl`` holds every register of the chip, the time base and the event
counters, and it runs the per-block commit sequence. It is an APB4 slave on
``clk``. The settings it hands to the data path come from registers (the pair
map and the coincidence policy through one gate), so the lanes and shared
units never see the decode logic. ``kgl_top`` wires the
lanes, the shared units and ``kgl_ctrl`` together behind one reset
synchronizer.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``kgl_ctrl``
     - structural, plus the registered ``STATUS.IDLE`` and singles-list enables
   * - ``kgl_ctrl_apb``
     - APB4 protocol, address decode, error checks, read pipeline, table accesses
   * - ``kgl_ctrl_regs``
     - global registers, quanta, table address, pair map
   * - ``kgl_ctrl_block``
     - one block's shadow and active copies and its commit handshake
   * - ``kgl_ctrl_time``
     - time base, sync, merge horizon, frame timer and commit slots
   * - ``kgl_ctrl_casc``
     - cascade registers, ring pair map and settings digest
   * - ``kgl_ctrl_counters``
     - every counter of the register map
   * - ``kgl_ctrl_event_bank``
     - counters of one block-indexed event source behind a shared incrementer
   * - ``kgl_ctrl_frame``
     - frame mark values for the egress

APB slave
^^^^^^^^^

We capture the request in the setup cycle and then spend one cycle on decode
and one on the check, so ``pready`` rises in the third cycle of the access
phase. The read multiplexer is split the same way. In the decode cycle every
register file reads the word at the captured offset (each block its own word,
the global page one word) and we register all of them. In the check cycle the
block index picks one of those words. A register read therefore samples its
register in the first access cycle, which is why a counter read returns the
value from before an increment in that cycle.

``TIME_LO`` and ``FRAME_NUMBER`` are the exception. The time base moves during
the access, and a read must show the value of the cycle in which it completes. The time unit hands over the next count and frame number (the
inputs of their flops), and the check cycle takes the read data from them. A
``TIME_LO`` read latches bits 47:32 for ``TIME_HI`` from the same value. For
example, a read whose check cycle has phase 3 returns the count after the step,
and a read whose check cycle brings an accepted sync returns ``SYNC_VALUE``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - State flop
     - Work
   * - setup
     - none (idle)
     - capture ``paddr``, ``pwrite``, ``pwdata``, ``pstrb``
   * - access 1
     - ``decode_q``
     - decode page, block and word, read every register file
   * - access 2
     - ``check_q``
     - static errors, final read multiplexer, time base words, latch
       ``TIME_HI``, start of a table access
   * - access 3
     - ``pready_q``
     - ``pready``, ``pslverr``, and at the end of the cycle the write

Most errors are known in the check cycle (unmapped or unaligned address,
read-only register, partial strobes, an illegal coincidence delay and window,
a table index out of range). A run-static write is decided in the completion
cycle itself, on ``CTRL.RUN`` and ``STATUS.IDLE`` of that cycle, because the
specification ties the outcome to the cycle the write completes. ``pslverr``
is therefore a small gate on flop outputs rather than a flop.

An access that is pending when reset ends has no setup cycle after reset. The
slave treats the first cycle after reset as its setup cycle, so such an access
completes in the fourth cycle after reset.

Table accesses
~~~~~~~~~~~~~~

``TABLE_DATA`` to a walk table is an ordinary register access. The lanes keep
their walk tables in flops and read them combinationally at
``ctrl_lane_walk_index``, which follows the index field of ``TABLE_ADDR``, so a
read goes through the same decode pipeline. A write pulses
``ctrl_lane_walk_write`` for its block in the completion cycle, and the entry
is written at the end of that cycle.

The tables have no reset, and the specification says that reset leaves them
alone, so a reset must never start a table write, move one to another table,
block or entry, or change its data. ``rst_n`` reaches the flops at different
times, and nothing bounds that skew, so any flop with reset can take its
reset value while its neighbours carry on for any number of cycles. A
multi-bit register cleared in part can hold a value that no access ever
gave it (``TABLE_ADDR`` cleared to the walk table of block 0, or an
address cleared from the pair map to ``TABLE_DATA``), and a write decided
from it would be a write that software never asked for.

We therefore decide table writes only from flops without reset and from
one-bit flags whose reset value means no write, which an early reset can
only clear:

* The APB slave keeps the access's address, data and strobes in flops
  without reset. Only the write bit is reset.
* It keeps copies of ``TABLE_ADDR`` without reset, which change at the
  completion of a ``TABLE_ADDR`` write or a ``TABLE_DATA`` access together
  with the register, and take the register's value in the first cycle after
  reset (``synced_q`` low), when no access can be under way. Table checks,
  the walk decode and the block builder's request use these copies.
* The access states (decode, check, table, done) are one flop each, with
  none set for idle, and every action is decoded from one of them. A reset
  that reaches some of them leaves the state it was or idle, never another.
* The slave takes an access only in its setup cycle (``apb_penable``
  low) or in the first cycle after reset (``synced_q`` low). A reset that
  clears the table or done state first leaves the slave idle while the
  master still holds the access in its access phase, and the slave does
  not take that access a second time. A held access is taken in the first
  cycle after reset, so a master that was not reset is answered, and while
  ``synced_q`` is held low by the reset no check cycle starts a table
  write.
* The walk strobe of each block (``walk_write_q``) is set from the check
  state (``check_q``), the decoded walk write of the decode stage
  (``walk_s2_q``), ``synced_q`` and the copies. The index and data
  (``walk_index_q``, ``walk_data_q``) have no reset and hold from the check
  cycle.
* The request to the block builder has no reset and is loaded only with its
  start, which is a one-cycle pulse.

A reset that arrives during a table access can then complete the write as
addressed or drop it, within the two clock edges that ``make elab`` checks.
There ``syn/table_writes.tcl`` proves it for every table RAM, from every
state that meets an invariant of the access states (which a step of the
design keeps), with the reset reaching the flops at any times and in any
order. Over more edges the setup-cycle rule above keeps an access from
being taken twice, which no check proves. It does not cover a reset that reaches only the valid flops of
the block builder's hit pipeline, which it applies to both runs alike
(section Tables of the block builder design says why).

Position and calibration entries go through the block builder's port. At the
end of the check cycle we raise ``ctrl_build_table_valid`` for one cycle with
the request, wait in ``table_q`` with the request held until
``build_ctrl_table_done``, then complete the access in the next cycle.
The read data is cut to the entry width (8 or 25 bits). The index steps after
every table access that completes without an error.

Registers and reconfiguration
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each block has a shadow copy, written by APB and returned by reads, and an
active copy that drives the lane (``kgl_lane_cfg_t``), admission and egress
(``kgl_block_share_cfg_t``) and the block builder (bypass). The coarse time
offset is run-static and has a single copy. The active lane copy is clamped to
the legal ranges when it is loaded, so a lane only ever sees ``m1``, ``m2``
and ``L`` from 2 to 32, ``d`` from 1 to 8 and ``PRE + POST`` from 1 to 32.
``PRE`` is cut to 32 first and then ``POST`` is cut so that the sum fits. If
both are 0, ``POST`` becomes 1. For example, ``PRE = 40`` and ``POST = 10``
reach the lane as 32 and 0.

The commit handshake with a lane uses three signals.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``ctrl_lane_commit``
     - offer to a block with a pending commit, open for one instant from
       every commit slot
   * - ``lane_ctrl_commit_ack``
     - the lane has taken the commit (it finishes a hit, then drains)
   * - ``lane_ctrl_apply``
     - end of drain

A ``COMMIT`` write sets the block's pending bit. The offer stays up for four
cycles because a lane looks at it only in the cycle its own instant steps, and
that cycle can have any phase against the time base. The lane ignores an offer
while it is in drain or settle, so the bit simply stays set and the offer is
repeated at the next slot. The ack clears the pending bit and marks the commit
as in progress. A ``COMMIT`` write in the same cycle as the ack wins, so that
commit stays pending for a second apply. When the lane pulses
``lane_ctrl_apply`` with a commit in progress, the clamped shadow is loaded
into the active copy at the end of that cycle, and in the next cycle the new
settings are visible together with a one-cycle ``ctrl_admit_block_clear``.
The copy takes the shadow of the apply cycle, so a shadow write that
completes in that cycle changes only the shadow and waits for the next
commit. ``COMMIT``, ``STATUS`` bit 1 and ``BLK_STATUS`` bit 8 show a commit as
pending from the cycle after the write up to and including the apply cycle,
because the in-progress flag clears at its end.

A relock after a tag error clears the block's admission as well, but it is
not an apply. It copies nothing and leaves the pending and in-progress bits
alone, so a pending commit stays pending. The lane has no pulse for it, and we
take it from ``lane_ctrl_state`` instead. The state shows settle right after
unlocked only when the lane locks again outside a drain, and the first state
of such a relock is shown from t0(k) + 22, with k the instant that the tag 0
of the relock starts. A relock inside a drain shows drain throughout, and the
apply at the end of that drain clears admission.

The clear has to fall after every single of a hit from before the tag error
and before the first single of a hit after the relock. A clear sent at once
could overtake the first kind, because a hit that completed just before the
tag error is still in the lane and the block builder when a quick relock
shows. The clear therefore waits 96 cycles (``relock_wait_q``) and reaches
``kgl_admit`` 97 cycles after settle shows, in cycle R + 119 for a relock on
the tag 0 of cycle R. The bound comes from these figures, with E the cycle of
the sample that broke the lock:

.. list-table::
   :header-rows: 1

   * - Event
     - Latest or earliest cycle
   * - relock
     - R >= E + 1
   * - last hit from before E leaves the lane (channel 3 of a + Heff by E - 1)
     - E + 23 at the latest
   * - its single enters admission (22 cycles, plus up to ``NUM_BLOCKS`` - 1
       of round-robin wait)
     - E + 44 + ``NUM_BLOCKS`` at the latest
   * - that single has passed the bucket stage (s6)
     - E + 50 + ``NUM_BLOCKS`` at the latest, E + 82 at 32 blocks
   * - first hit after the relock leaves the lane (settle of at least 9
       instants, Heff >= 24)
     - R + 159 at the earliest
   * - its single enters admission
     - R + 181 at the earliest

A clear in cycle c acts on the singles that enter admission from cycle c on,
and a single that is between s1 and s6 in that cycle would see part of the
clear, so every earlier single must be past s6 by c. At 32 blocks the clear
in R + 119 >= E + 120 leaves 38 cycles of margin on the early side and 62 on
the late side. ``kgl_top_chk`` asserts at every clear, after an apply as after
a relock, that the block builder holds no hit of the block and that none of
its singles entered admission in that cycle or the five before it. It also
asserts that no hit of the block leaves the lane from the cycle after the
relock shows up to its clear.

A second relock reloads the wait. One that shows 95 cycles or less after the
first takes the first one's place, so only its own clear comes. One that shows
exactly 96 cycles after the first meets the cycle in which the first clear is
set, so both clears come, 97 and 193 cycles after the first relock. Neither
case lets a single of the block in between, because the lane was unlocked or
in settle all along.

Commit slots come from the time base, one cycle after a count step. At a
frame boundary the slot is taken, and every count step is a slot when
``CTRL.RUN`` is clear or ``FRAME_PERIOD`` is 0 in the step cycle itself. The
step of an accepted sync is never a slot. The offer drops as soon as the ack
arrives.

An offer opens only in a slot cycle, and only for a block that was pending
in the step cycle before it, that is for a write that completed before the
step. A write that completes in the step cycle or in the three cycles after
it waits for the next slot, although the window of the current one is still
open. The lane dates a commit by the step before the first cycle of its
offer, so an offer opened inside the window would start the commit one
instant early. For example, with ``FRAME_PERIOD`` 0 and a step in cycle S, a
write completing in cycle S - 1 is offered from S + 1, and one completing in
cycle S is offered from S + 5.

Quanta and the ``WEIGHT`` fields have their own active copies. They are loaded
in the boundary cycle of a frame, and in every cycle while ``CTRL.RUN`` is
clear. Run-static registers (coincidence settings, energy shift, pair map,
coarse offsets) have no shadow. They can only change while the run bit is
clear and the chip is idle. The pair map reaches ``kgl_coinc`` already folded,
so entry ``[i][j]`` is set only when both ``PAIR_MAP_i`` bit ``j`` and
``PAIR_MAP_j`` bit ``i`` are set. A stored policy of 3 is read back as written
and reaches ``kgl_coinc`` as all pairs.

``STATUS.IDLE`` is the registered AND of the idle outputs of every lane, the
block builder, admission, the merge, the coincidence unit and the cascade
unit. It resets to 1.

Cascade registers and digest
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The cascade registers sit in the global page above the existing words, so the
decoder takes nine word bits (``paddr[10:2]``) and every offset from 0x800 up
is unmapped. ``kgl_ctrl_casc`` holds ``CASC_CTRL``, ``CASC_SLACK`` and the
``CASC_PAIR_MAP`` words, and ``kgl_ctrl_counters`` holds the seven cascade
counters.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Held in
   * - 0x200, 0x204
     - ``CASC_CTRL``, ``CASC_SLACK``
     - ``kgl_ctrl_casc``, run-static
   * - 0x208
     - ``CASC_STATUS``
     - read from ``casc_ctrl_status`` in the decode cycle
   * - 0x210 to 0x228
     - cascade counters
     - ``kgl_ctrl_counters``
   * - 0x400 + 4m
     - ``CASC_PAIR_MAP`` word ``m`` (ring block ``m/2``)
     - ``kgl_ctrl_casc``, ``m`` below ``4*NUM_BLOCKS``

A ``CASC_SLACK`` write whose bits 7:0 are below 48 fails in the check cycle,
like an illegal coincidence delay. Bits above the field are ignored, as in
every other register, so the upper limit of 255 is the field itself.

The pair map reaches ``kgl_coinc`` for ``2*NUM_BLOCKS`` ring blocks and folded
as before. With ENABLE set it comes from the ``CASC_PAIR_MAP`` words, and with
ENABLE clear the own quarter ``[0, NUM_BLOCKS)`` comes from ``PAIR_MAP_i`` and
the rest is 0. The position handed to ``kgl_coinc`` and the cascade unit is 0
while ENABLE is clear, whatever ``CASC_CTRL.POSITION`` holds.

The digest is the CRC-16 over the read values of ``BUILD``,
``SYNC_VALUE_LO``, ``SYNC_VALUE_HI``, ``COINC_WINDOW``, ``COINC_DELAY``,
``COINC_POLICY``, ``ENERGY_WINDOW``, ``ENERGY_SHIFT``, ``CASC_SLACK`` and the
``4*NUM_BLOCKS`` pair map words, in this (address) order. We do not build it
as one XOR tree over up to 137 words. A small engine fetches one word per
cycle into a register and folds it into the CRC in the next cycle. Every
write that completes to one of those registers restarts the engine, and the
digest output only takes the result of a pass that ran to its end without a
restart. The output therefore moves once, ``9 + 4*NUM_BLOCKS + 2`` cycles
after the last such write (75 cycles at 16 blocks, 139 at 32). Reset clears
the digest to 0 and starts a pass, so the reset settings have their digest
from that many cycles after reset.

``SYNC_VALUE`` is an RW register, so a write during a run restarts the engine
too. That is harmless, because the output keeps the old digest until the new
one is complete.

With ENABLE set, a sync is accepted only when the cascade unit also reports
PEER_IDLE in the cycle of the sync. ``ctrl_casc_restart`` is the accepted sync
registered, so it is high in the cycle after the sync, which is the first
cycle that shows the loaded count with phase 0. The cascade unit can then take
``F`` from that count. ``ctrl_casc_idle`` is ``STATUS.IDLE`` with ``CTRL.RUN``
clear, both from flops.

Time base and frames
^^^^^^^^^^^^^^^^^^^^

The phase counts every cycle and the count takes ``count + 1`` when the phase
wraps. We compute ``count + 1`` one cycle ahead because the count only moves
every fourth cycle. An accepted sync loads ``SYNC_VALUE`` and restarts the
phase at 0 at the end of the cycle in which it arrives. The next cycle shows
the loaded count with phase 0, and the count steps four cycles later. The
merge horizon ``count - 256`` is registered and goes to both admission and the
merge, so it lags the count by one cycle.

The frame timer restarts in the first cycle with the run bit set, and that
cycle's own phase-3 edge already counts when it has one. We keep the timer as
"steps so far plus one" (``steps_next_q``), so the boundary test is a single
compare with ``FRAME_PERIOD`` and the run start only muxes in the constant 1.
``FRAME_PERIOD`` is compared straight from its register, which makes a write
count from the next cycle like every other register. While it is 0 the timer
holds. A boundary raises ``time_frame_boundary`` for one cycle. That cycle
shows the new count, which becomes the boundary time of the mark. The first
boundary of a run carries frame number 0, and ``FRAME_NUMBER`` shows the
number of the last boundary.

Note that the run start must not take priority over a phase-3 edge in the
same cycle. A run whose first cycle ends an instant would otherwise put every
boundary one sample late.

The egress reads a mark while it sends it. It takes the number and time with
the header beats, reads the counter words with ``egress_ctrl_frame_read``
(data one cycle later, word ``2b`` is ``{PILEUP, ACCEPTED}`` and word ``2b+1``
is ``{DEAD_TIME, LOSS}``) and reports ``egress_ctrl_frame_taken`` after the
last word. We therefore never change the mark that is shown. A boundary while
a mark is shown fills a second slot, and later boundaries merge into that
slot. When the shown mark is taken, the second slot becomes the shown mark.
Each slot holds the four counters of every block, so a 16-block build keeps
4,096 flops of frame values.

Counters
^^^^^^^^

Every counter is a plain 32-bit register that wraps and is cleared only by
reset. The lane counters see a strobe from every lane in every instant, so
each of them has its own incrementer behind one register stage of the lane's
events. Block builder drops, admission outcomes and singles-list drops arrive
as at most one record per cycle with a block index. Each of these three
sources has one shared incrementer. The record is registered, the addressed
counter is read in the next cycle and written back incremented in the cycle
after that. When two records for the same counter follow each other, the
second takes the first one's sum straight from the adder, because the first
has not reached its register yet. ``LOSS`` adds up to four events per cycle
(drain loss, no time, a block builder drop and an admission drop) in its own
adder. The cascade counters each have their own adder behind one register
stage, because ``CASC_RX_LOST`` can add up to 131,071 and ``CASC_PAIR_LOST``
up to 2 in one cycle.

.. list-table::
   :header-rows: 1

   * - Source
     - Counters
     - Latency to the register
   * - lane events
     - ``PILEUP``, ``DRAIN_LOSS``, ``NO_TIME``, ``DEAD_TIME``, ``TAG_ERRORS``,
       ``OVERRANGE``, ``STUCK_EVENTS``, ``SNAPSHOT_DROP``
     - 2 cycles
   * - block builder
     - ``INVALID_ENERGY``, ``DISABLED_CRYSTAL``
     - 3 cycles
   * - admission
     - ``ACCEPTED``, ``ADMISSION_DROP``, ``BUFFER_FULL_DROP``, ``LATE_DROP``
     - 3 cycles
   * - egress
     - ``SINGLES_LIST_DROP``
     - 3 cycles
   * - all of the above
     - ``LOSS``
     - 2 cycles
   * - coincidence unit and sync
     - ``PROMPTS``, ``DELAYED``, ``KILLED_MULTIPLES``, ``WINDOW_OVERFLOWS``,
       ``DELAY_LINE_DROPS``, ``SYNCS_IGNORED``
     - 2 cycles
   * - cascade unit and coincidence unit
     - ``CASC_TX_SINGLES``, ``CASC_TX_DROP``, ``CASC_RX_SINGLES``,
       ``CASC_RX_LATE``, ``CASC_RX_LOST``, ``CASC_RX_ERROR``,
       ``CASC_PAIR_LOST``
     - 2 cycles

Top level
^^^^^^^^^

``rst_n`` goes through ``kgl_reset_sync`` and every unit sees only the
synchronized reset. The slave holds ``pready`` low in reset, the egress holds
``m_axis_tvalid`` low and the lanes ignore their samples, so no port accepts a
transfer while the logic behind it is in reset. ``apb_pprot`` is ignored.

The top level also ANDs ``apb_pready``, ``apb_pslverr`` and ``m_axis_tvalid``
with the synchronized reset. At power-up the synchronizer output can be low
from the start without a falling edge, and then the flops behind those outputs
keep their start value until the first clock edge. With the gate the outputs
are low for the whole reset, from before that edge.

The gate takes its reset from a second ``kgl_reset_sync`` (``u_port_reset_sync``)
with a fanout of three. Hung on the chip-wide reset net, the three output
paths would wait for the insertion delay of the whole reset tree. The two
synchronizers release on the same edge in simulation. In silicon they can
resolve a release one cycle apart, which is harmless, because none of the three
handshakes can rise in the first cycle after reset. We use a second instance
rather than a second last stage inside the wrapper, because synthesis merges
identical flops within a module but keeps every ``kgl_`` instance separate.

Checkers
^^^^^^^^

``kgl_ctrl_chk`` and ``kgl_top_chk`` are bound in ``kgl_ctrl_bind.sv``.

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - ``kgl_ctrl_chk``
     - ``pready`` only in the access phase and in its third cycle (later only
       for position and calibration accesses, and never past 64 cycles),
       ``pslverr`` only with ``pready``, no ``pready`` in reset or in the first
       cycle after it, count steps of one, sync loads, ``TIME_LO`` reads that
       show the count of the completion cycle, horizon, commit offers
       only to pending blocks, opened only in the cycle after a count step
       that no sync gave and withdrawn after the ack, a pending bit that
       clears after the apply cycle of a taken commit and reads of ``COMMIT``,
       ``STATUS`` and ``BLK_STATUS`` that show it as it stood in their first
       access cycle, active copies that change only after the apply of a taken
       commit or a frame boundary and that hold the shadow words written before
       the apply cycle, an admission clear exactly one cycle after each apply
       and 97 cycles after each change from unlocked to settle that no other
       follows within 95 cycles, clamped
       windows, run-static settings that move only while idle with the run
       bit clear, a legal coincidence delay, a table start only with no request
       under way and the request held until done, event kinds and blocks, frame marks held until taken, a legal slack and ``pslverr`` for an illegal one,
       no position while ENABLE is clear, the coincidence ring settings equal
       to the cascade settings, a symmetric pair map that is the own map
       while ENABLE is clear, ``ctrl_casc_idle``, and ``ctrl_casc_restart``
       exactly in the cycle after each accepted sync
   * - ``kgl_top_chk``
     - APB ``pready`` and ``pslverr`` rules, quiet ports in reset,
       ``tvalid``, ``tdata`` and ``tlast`` held until ``tready``, ``tlast`` on
       the beat given by the header length, legal header lengths, known
       outputs after reset, an empty block builder at every commit apply,
       at every admission clear an empty block builder and no single of the
       block in the first six admission stages, and no hit leaving a lane
       between a relock and its clear

Checks run
^^^^^^^^^^

``kgl_top`` passes ``verilator --lint-only -Wall`` in all 27 builds of
``NUM_BLOCKS`` 4, 16 and 32, ``SAMPLE_WIDTH`` 12, 14 and 16 and
``MERGE_DEPTH`` 64, 128 and 512, apart from a ``SYNCASYNCNET`` warning on the
synchronizer flops of ``kgl_reset_sync``, which are by design both the source
of the reset and a shift register. slang reads the top level with the
checkers, and Yosys finds no latch and no problem in ``kgl_ctrl`` at 4 blocks.

Reset values, every ``pslverr`` case, walk, position and calibration accesses,
the commit sequence, frame marks, counters and sync were checked in simulation
at 4, 16 and 32 blocks with the checkers bound, using a unit testbench that is
not kept in the project. A short run of the whole chip at 4 blocks (register
reads, one commit, frame marks at a period of 10 instants) passed with both
checkers bound. The top-level tests have not been run against this unit yet.

The cascade additions have their own unit test, ``tb_kgl_ctrl_casc``
(``dv/unit/kgl_ctrl_casc``), which drives ``kgl_ctrl`` at 4, 16 and 32 blocks
over APB and at its cascade inputs, with the checkers bound. A register model
written from the specification predicts every read value, ``pslverr`` and
``prdata``. The test covers reset values, the decode of the new page and of
the words beyond the pair map, the ``CASC_SLACK`` range, the run-static rule
for the new registers, ``CASC_STATUS``, the seven counters with several
events per cycle and a wrap of ``CASC_RX_LOST``, the pair map handed to
``kgl_coinc`` under both settings of ENABLE, and the sync rule with PEER_IDLE,
``STATUS.IDLE`` and ``CTRL.RUN`` changing around the sync. The digest is
compared with a CRC written in the testbench, which is first checked against
the published check value of CRC-16 with this polynomial and initial value
(0x29B1 for the ASCII string ``123456789``). The test also requires that the
digest output never shows a value that no state of the settings had.
