Test plan
=========

The top-level tests drive the whole chip, ``kgl_top``, from its ports and check
everything that comes out against the C reference model. They run with
assertions on, random initial state and fixed seeds. The testbench top,
``tb_kgl_top`` in ``dv/top/``, is built once for each configuration of
``NUM_BLOCKS``, ``SAMPLE_WIDTH`` and ``MERGE_DEPTH`` and runs the test that
``+test=<name>`` names, so every test of one configuration shares one build.
The shared bench in ``dv/top/common/`` holds the parts every test uses, and
``dv/top/top.mk`` lists every test with its configuration, seeds and
plusargs.

A test is the file ``dv/top/tests/<name>.svh``, which holds the task
``<name>_body``. The task may declare its own localparams and variables, uses
``u_bench`` and the three parameters of ``tb_kgl_top``, takes its seed from
``test_seed()`` (``+seed``, 1 by default) and ends with
``u_bench.finish("tb_<name>")``, so the run prints ``PASS tb_<name>``. Some
tests need functions, tasks or variables beside the body, which a task
cannot hold. Those go into a generate block named after the test in the same
file (``kgl_top_counters`` is an example), so their names cannot clash with
another test's. ``kgl_top_stream_log``, which records the output stream of
two runs for comparison, is instantiated in every build as ``u_log``. A new
test takes one line in ``tb_kgl_top.sv``, ```KGL_TOP_TEST(<name>)``, which
includes the file and runs the task under ``+test=<name>``, and one line in
``top.mk``. A line in ``top.mk`` can also run the task of another test under
a name of its own and with other plusargs. An unknown test name fails the
run. Two chips joined by their cascade ports run on a bench of their own,
``tb_kgl_ring`` in ``dv/ring/``, whose tests follow the same pattern (see
Two-chip bench).

Bench
-----

The bench runs one cycle engine on the rising clock edge. In every cycle after
reset it hands the lane inputs, the APB access that completes and the ``sync``
pulse to the model, then steps the model by one cycle, so the model and the chip
see exactly the same stimulus in the same cycle. The first model cycle is the
first cycle after reset as ``doc/interface.rst`` defines it.

.. list-table::
   :header-rows: 1

   * - Part
     - What it does
   * - lane drivers
     - Every lane is fed each cycle from the C waveform generator over DPI. A
       quiet generator (noise and pedestal only) runs all the time, and a traffic
       generator is switched in per lane on a tag-0 cycle. Lanes can be skewed by
       0 to 3 cycles, and a test can force one value onto every lane.
   * - APB driver
     - Setup and access phases from a request queue, back to back when requests
       wait. It checks that ``pready`` comes in the third access cycle (a
       ``TABLE_DATA`` access within 64 cycles) and compares ``pslverr`` and the
       read data with the model. The read data must be 0 when a write or an
       access with ``pslverr`` completes.
   * - register sequences
     - C code that includes ``sw/include/kgl_regs.h`` builds every access of a
       named sequence (``blocks``, ``coinc``, ``tables``, ``errors``,
       ``counters`` and so on). A sequence can state the outcome it expects, which
       is then checked against the model as well.
   * - stream sink
     - Drives ``tready`` from a link profile and parses the packets by header
       type and length, checking that ``tlast`` comes exactly on the last beat
       and that every block's singles rise in time. Every beat also goes to the
       model's checker.
   * - record checker
     - A checker bound to ``kgl_blockbuild`` (``kgl_top_model_chk``) takes
       every hit a lane hands to the block builder and every single the
       builder makes, and compares them field by field with the model's, in
       order per block. A difference there names the unit before it reaches
       the stream.
   * - end of run
     - Clears the run bit, waits until ``STATUS.IDLE`` and the model agree, drains
       the stream, closes the model's checker and reads every counter.

Hits and built singles are compared in full: time, the four channel
energies, timing channel, qualified channels and flags of a hit, and time,
crystal, energy, position and flags of a single. Records of one block are
paired by time, and a record that finds no partner within 2,048 cycles is
reported as missing on the other side.

The link profiles are always ready, 10 Gb/s (25 beats in every 72 cycles, as
credit), random ready on top of the link rate, long stalls, and a throttled
link at 2 beats in 72 cycles, which is slower than the singles list at 8 M
singles/s.

Checks
^^^^^^

Prompt and delayed records must match the model packet for packet and in
order. A record the chip leaves out or adds is reported on its own, by the
time of the later single, so the rest of the stream is still compared.
Singles-list packets must match per block and in order, where an entry
the chip dropped is skipped. Frame marks are checked for their structure and
rising numbers, and each mark's number must be one of the model's boundaries
(numbers the chip merged are skipped), with the boundary time of that
boundary. The model does not predict the counts in a mark, so
``kgl_top_frame_counts`` checks them against the delivered singles and the
registers, and ``kgl_top_commit_frame`` compares them with the model
where the specification fixes them. Packets of different classes may come in any order.

Counters read at the end of a run must equal the model's, with these
exceptions. Where the model marks a block's buffer split as uncertain, only
``ACCEPTED + BUFFER_FULL_DROP`` is compared, and ``LOSS`` is not compared
because it holds the buffer-full count. ``SINGLES_LIST_DROP`` is not
compared with the model. Instead, for every block with the singles list on,
``ACCEPTED`` must equal the delivered singles-list packets plus
``SINGLES_LIST_DROP``.

The model releases buffered singles at the merge horizon and knows nothing of
the link, so a test that stalls the merge tells the model when the merge is
stopped (``kgl_dpi_hold_merge``). It does so only once the coincidence queues
are full and the slack behind them is used up, and lets go when the link
opens again, with no traffic on the blocks under test in between. While the
merge is held, every buffer outcome of a block that is alone in taking pool
entries is exact. The held merge keeps its progress below the oldest single
in the buffer, as the chip's must, so copies leave the delay line and prompt
pairs are decided only as far as the merged stream allows. Records and delay
line drops are therefore the same whenever the hold starts, and a test in
which no block can be refused for space may hold the merge as soon as the
queue can be full.

The accounting identity is checked against the generator, not the model. The
bench counts every pulse the traffic generator placed on a lane while the run
bit was set, and at the end this count must equal the sum of the outcome
counters of the block. A lane is handed back to the quiet generator only in a
gap of at least 48 instants after its last pulse, so no pulse is cut.

A watchdog ends a hung run, every wait for idle has a limit, and a run passes
only when it prints ``PASS`` with no error.

Two-chip bench
^^^^^^^^^^^^^^

``tb_kgl_ring`` holds two copies of the shared bench on one clock, chip 0 at
ring position 0 and chip 1 at position 1, each with its own lane drivers, APB
driver, stream sink and C model. Both chips leave reset in the same cycle, and
their models are joined into one ring, so each model sees the singles of both
chips and predicts the records that its own chip owns. A ``kgl_board_link``
carries each direction. It gives the 10 Gb/s rate as a credit of 25 beats in
72 cycles, a latency of up to 100 cycles with jitter, random stalls, a hold at
either end, bit errors, cut and joined packets (a flipped ``tlast``) and a
deserializer of 256 beats that backs up into the sender, and it never reorders
or repeats a beat. ``kgl_casc_monitor`` checks every packet a chip sends
against the packet rules of the specification (two beats, check code, type,
reserved bits, the sender's own blocks, START up to the first numbered single,
singles in ring order above the last progress, and a progress that never
falls). ``kgl_casc_receive_chk``, bound into every board link, sorts the
delivered packets as the receiver must (damaged, foreign block, good, numbers
missing). ``kgl_ring_order_chk``, bound into ``kgl_top``, asserts that the
ring stream into ``kgl_coinc`` rises in (time, global block) and that no single
enters it at or below a ring progress already handed over.

A sync goes to both chips in one cycle, once each shows PEER_IDLE without
SPLIT. At the end of a run both chips must be idle again 1,000 cycles after
they first went idle, because singles can still be on a link, and then both
models are closed and every counter is compared. ``CASC_RX_ERROR`` and
``CASC_STATUS`` are read without the model, which cannot know what a link
damaged. The fault tests take the models apart and clear the pairs across the
chips in ``CASC_PAIR_MAP``, so under all pairs each chip's records follow from
its own singles. They also check the cascade counters against the links:
``CASC_RX_ERROR`` against the damaged and foreign packets delivered,
``CASC_RX_LOST`` against the numbers missing in good packets,
``CASC_RX_SINGLES`` plus ``CASC_RX_LATE`` against the good singles delivered,
and ``CASC_TX_DROP`` and ``CASC_TX_SINGLES`` against the numbers the sender
skipped and used. A test is the task ``<name>_body`` in
``dv/ring/tests/<name>.svh``, and ``dv/ring/ring.mk`` lists every test with
its build, seeds and plusargs. Each configuration is one build, without the
block builder's record checker, which follows a single model.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 12 46 24

   * - Test
     - Build
     - Covers
     - Review cases
   * - ``kgl_top_reset``
     - 16, 14, 128
     - A register read in the first cycle after reset with overrange codes on
       every lane, reset values of every register (ID and BUILD included),
       every ``pslverr`` case, a write pending over the end of reset, tables
       kept over reset, reset in mid-traffic under random backpressure, then
       a write whose setup phase is the first cycle after that reset (read
       back) with overrange codes on every lane in the same cycle (no
       counter moves, because every block is disabled), and a full run
       afterwards.
     -
   * - ``kgl_top_chain``
     - 16, 14, 128
     - The full chain of blocks 0 and 15 with walk, position and calibration
       tables (one crystal in 16 disabled), an amplitude sweep from 5% to 95%
       of full scale, singles list and prompt pairs against the model, and
       the accounting identity. Block 15 has a token bucket of depth 2 that
       refills about 0.6 tokens per pulse, so it must lose singles to
       admission, and a coarse offset of -37/64 sample.
     - 8 (apply), R6
   * - ``kgl_top_reset_stall``
     - 16, 14, 128
     - Reset under random backpressure at a moment when a packet has had at
       least one beat taken, ``tvalid`` is high and ``tready`` is low. The
       sink then stays stalled. A ``TIME_LO`` read (which must return 0)
       starts in the first cycle after reset, with overrange codes on every
       lane in that cycle, and a ``STATUS`` read (idle, nothing pending) and
       a write follow back to back. ``tvalid`` must stay low for 3,000
       cycles, every register must read its reset value, and a full run
       afterwards must meet the identity.
     -
   * - ``kgl_top_relock``
     - 16, 14, 128
     - Frames every 64 instants, so a commit starts at the next boundary. In
       four rounds block 6 gets one pulse, and while its single is in
       flight the lane is held invalid from 12 instants before the start
       step, the commit is written 8 instants before it, and the lane locks
       again one instant before the step, in the step cycle, one instant
       after it and four instants after it. Once the model and the chip have
       both finished the commit, the block's dead time, tag errors, drain
       losses, status and ``COMMIT`` are compared with the model, and the
       stream, the counters and the identity at the end.
     -
   * - ``kgl_top_commit_phase``
     - 16, 14, 128
     - Commits to block 2 while it is locked and running, with Poisson
       singles on the other blocks. Four rounds start from reset without a
       sync, each releasing reset in the cycle that puts the lane's tag 0 in
       another phase of the time base, and a fifth accepts a sync with the
       lane skewed by 2 cycles against block 0. In each round 16 commits of
       new hold-off and baseline settings are written one cycle later
       against a placed pulse than the one before, so the write meets every
       phase and the pulse falls before, at and after the first drain
       instant. Each commit is followed by a ``BLK_STATUS`` read in
       mid-drain and, once the block is idle again, reads of ``COMMIT``,
       ``BLK_STATUS``, ``DRAIN_LOSS``, ``PILEUP`` and ``DEAD_TIME``, each
       compared with the model. A second pulse after each apply checks the
       new baseline.
     - R9
   * - ``kgl_top_commit_frame``
     - 16, 14, 128
     - Commits that start at frame boundaries (every 320 instants) to
       blocks 8 to 11, whose lanes are skewed by 0 to 3 cycles, so their tag
       0 falls in a different phase of the time base on each block. One
       round runs from reset without a sync and one after a sync, with
       Poisson singles on the other blocks. In each round 11 commits of new
       hold-off, baseline and channel gains complete 401, 5 to 1 cycles
       before a boundary step, in the step cycle and 1 to 4 cycles after it.
       On every tested block hand-placed pulses come before the write, on
       the deciding instant that a start at the wrong step would have (the
       first step after the early write, or the boundary that a write in or
       after the step cycle misses), near the deciding instant ``n`` (30,
       27, 6, 5 and 1 instants before it, on it and one after, or none), and
       after the apply. With a hold-off of 24, the hit of the pulse 27
       instants before ``n`` ends at ``n - 3``, after the commit has reached
       the lane, and the drain must still start at ``n``. The test computes
       from the specification the start step, ``n`` of each block and the
       first drain instant, and checks in the model the pending bit from the
       cycle after the write up to the apply in t0(D) + 126, the first drain
       instant to the cycle, the end of the drain between the last drain
       instant and the next one, the drain losses and pile-ups, and
       ``FRAME_NUMBER`` at every step. The chip is compared with the model through ``FRAME_NUMBER`` read
       across the boundary, ``COMMIT`` and ``STATUS`` bit 1 after the write,
       ``BLK_STATUS`` a frame before a late start, in mid-drain and in
       settle, the counters of the tested blocks once idle, the hits and
       singles around every apply, and the stream. Every frame mark must
       carry the time that the specification gives for its number, counts
       that never fall, and, at boundaries where the tested blocks have been
       quiet for 280 instants, their ``ACCEPTED + LOSS``, ``PILEUP`` and
       ``DEAD_TIME`` as the model has them. The last mark, at a boundary
       with the whole chip quiet, must equal the counters read at the end.
     -
   * - ``kgl_top_relock_drain``
     - 16, 14, 128
     - Frames every 64 instants and pair bursts on blocks 8 to 15 only, so
       singles of other blocks are in flight at every start and no pulse of
       theirs meets a clear run bit. Block 6 has its tag 0 one cycle (seed 1)
       or three cycles (seed 2) after each step. In four rounds its lane is
       held invalid over the start boundary and locks again on its first tag
       0 after the next step, with a step pulse on the instant that the
       apply cuts or on the one before, or with the run bit clear for two
       instants of the relocked drain and the lock kept or lost again. In two
       more rounds a second commit is written inside the drain by instants
       of a first one, with a pulse on the deciding instant of the boundary
       that takes it or on the instant before. The drain losses of each
       round are checked against the specification in the model, and the
       block's dead time, tag errors, drain losses, status and ``COMMIT``
       against the model, then the stream, the counters and the identity of
       the other blocks.
     - R11, R12
   * - ``kgl_top_relock_apply_cycle``
     - 16, 14, 128
     - Block 2, driven by the test with its pedestals, takes commits with
       ``FRAME_PERIOD`` 0 in 117 rounds, in sets of nine. Five sets drain by
       instants from D with the apply in A = t0(D) + 126. In one of them the
       lane keeps its lock, and in four it loses the lock in instant D + 8 and
       locks again on a tag 0 of cycle t0(D) + 121 to t0(D) + 124, so the last
       drain instant ends in each of the cycles t0(D) + 124 to t0(D) + 127.
       Eight sets drain by the time base with the apply in A = S + 128. In four
       a commit drained by instants disables the block before each round, and
       the round's commit enables it again, with the lane's tag 0 in A to
       A + 3. In four the lane loses its lock before the commit is written and
       locks again on a tag 0 of S + 60 or S + 62, inside the drain, or of A or
       A + 1. In each set a read of ``COMMIT``, ``STATUS`` or ``BLK_STATUS``,
       taken in turn, samples in A - 2, A - 1, A, A + 1 or A + 2, and a
       ``BASELINE`` write that raises B from 2 to 4 completes in A - 2, A - 1,
       A, A + 1 or A + 2. The model's pending bit must be set up to A and clear
       from A + 1 on, and the pending bit of every read must equal the model's
       in the cycle it samples. The model must settle with B = 4 after a write
       that completes by A - 1 and with B = 2 after a later one, and the
       block's dead time, tag errors, drain losses, status, ``COMMIT`` and
       ``BASELINE`` must equal the model once it is idle again. At the end
       every counter must equal the model's and the identity must hold with
       pile-up as the only loss.
     -
   * - ``kgl_top_drain_relock_early``
     - 16, 14, 128
     - Block 6 alone, with ``FRAME_PERIOD`` 0, takes 212 commits while it is
       locked and idle, 53 with its tag 0 in each phase of the time base
       (three cycles after each step first, then a new lane skew restarts
       the quiet source). In each drain by instants from n the lane is valid
       low in one cycle t0(n) + L and on every tag 0 after it up to its relock
       on the tag 0 of t0(n) + R, for every L from 4 to 15 and every R up to
       24, and for five losses later in the drain, the last relocking on the
       sample that meets the clear in t0(n) + 128. The model's dead time over
       the drain must equal the rule of the specification, with the steps
       counted by the test, and the block's dead time, tag errors, drain
       losses, status and ``COMMIT`` must equal the model once the block is
       idle again.
     -
   * - ``kgl_top_relock_bucket``
     - 16, 14, 128
     - Block 6 alone, in 13 rounds, takes a ``TOKEN`` commit (depth 2 to 5
       at rate 0, and depth 3 at 1/1024 token per sample), a burst of pulses
       60 instants apart, one cycle with its lane valid low, its relock and
       settle, and 500 instants later a burst of depth + 2 pulses. The error
       comes 100 instants after the first burst in each slot of an instant,
       or 0 to 57 cycles after the first burst's last hit leaves the lane, so
       its single meets admission around the relock. Each burst's accepted
       and dropped singles in the model must match the specification (a full
       bucket after the relock, the last single of the first burst against
       the level before it), ``ACCEPTED`` and ``ADMISSION_DROP`` between and
       after the bursts must equal the model, and the stream, the counters
       and the identity are checked at the end.
     -
   * - ``kgl_top_relock_twice``
     - 16, 14, 128 and 32, 16, 512 (``kgl_top_relock_twice32``)
     - Block 6 alone, in 13 rounds, takes a ``TOKEN`` commit of depth 2 to 5
       at rate 0 and settles. Its lane is then valid low for one cycle, in
       slot (seed + round) mod 4 of an instant, and again 90 to 102 cycles
       later, so the lane locks again twice, 88 to 104 cycles apart and 96
       apart in four rounds of each seed. About 2,000 cycles later come
       depth + 2 pulses 60 instants apart. The model must count two tag
       errors and accept depth singles and drop two, as the specification
       has it after the second relock, ``ACCEPTED``, ``ADMISSION_DROP``,
       ``TAG_ERRORS``, ``DEAD_TIME``, ``DRAIN_LOSS`` and the block's status
       must equal the model, and the stream, the counters and the identity
       are checked at the end.
     -
   * - ``kgl_top_pairs``
     - 16, 14, 128
     - Back-to-back pairs between random blocks under all pairs, kill all
       (with an energy window inside the pulse range) and highest energy (with
       one pair of blocks excluded by the pair map), prompt and delayed, frame
       marks every 3000 instants.
     - 4, 5, R2
   * - ``kgl_top_time``
     - 16, 14, 128
     - Skewed lanes, a sync while idle to 3000 instants before the 48-bit wrap,
       equal times from blocks 2 and 9 paired across the wrap, a sync during
       the run and one after the run with singles in flight (both ignored), and
       a sync once idle again.
     - 7, R4
   * - ``kgl_top_static``
     - 16, 14, 128
     - Two runs after two resets with skewed lanes. The second writes every
       kind of run-static register during the run and just after the run bit
       clears, and both its stream and its counters must equal the first run,
       which reads the same registers instead.
     - 9, 10, R4, R5
   * - ``kgl_top_target2``
     - 16, 14, 128
     - Target 2: Poisson pulses at 500 k/s on each of 16 blocks, the identity
       per block with pile-up as the only loss, then the same on the throttled
       link with the singles-list reconciliation. Each phase prints its
       aggregate and per-block rates, accepted singles, pile-up, other losses
       and unaccounted pulses next to the required values.
     - 1, 11, R1, R6, R7
   * - ``kgl_top_backlog``
     - 16, 14, 128
     - Pairs with the longest delay (1,024 samples) while the link stalls for
       40,000 of every 70,000 cycles, so the coincidence queues fill and stall
       the merge, and the backlog drains when the link returns.
     - 4
   * - ``kgl_top_coinc_trickle``
     - 16, 14, 128 and 32, 16, 512 (``kgl_top_coinc_trickle32``, on seeds
       3 and 4)
     - Every block in bypass with its singles list on and ``ENERGY_SHIFT``
       at 2, Poisson pulses at least 26 and on average 40 instants apart for
       5,000 instants and about 80 back-to-back pairs between random blocks,
       both windows under all pairs, while ``tready`` is high only in the
       last 49 cycles of every 500. The window (20/64 sample at 16 blocks,
       5/64 at 32) holds the records near the link's average share, so the
       coincidence queues fill for whole stall periods and records wait in
       the windows' output stages while the arrays take further singles,
       but no single is refused for buffer space. Every record must match
       the model, and the singles list is reconciled.
       ``kgl_top_coinc_trickle_wide`` runs the same case at the reset window
       of 32/64 sample on seeds 1 to 4. It is a known failure, because
       singles refused for buffer space there leave the model's stream
       behind.
     - 4
   * - ``kgl_top_coinc_quiet_stall``
     - 16, 14, 128 and 4, 12, 64 (``kgl_top_coinc_quiet_stall4``)
     - The prompt window alone under all pairs, without the singles list,
       while ``tready`` stays low. Blocks 0 and 1 fire together 70 times,
       40 instants apart, so the prompt queue fills and at least three
       records wait inside the coincidence unit. Then block 2 alone fires
       20 pulses per block of the build, 60 instants apart, whose singles
       pair with nothing and pass the prompt window while the records wait.
       With the link still stopped, the model must have decided all 70
       records and ``PROMPTS`` must be at least three lower. Then the link
       is released, and the stream, the counters and the identity must
       equal the model, with no single refused for buffer space.
     -
   * - ``kgl_top_coinc_loss``
     - 16, 14, 128
     - Trains of 20 bursts, 40 instants apart, in which 13 blocks fire
       within one sample, so 13 singles fall inside one prompt window of
       255/64 sample. They run under kill all and highest energy on the full
       pair map, with the link stalled through the train, and under all
       pairs on a pair map that joins every block to the last one only. A
       pulse on block 3 comes first and a train spans less than the delay of
       1,024 samples, so the delay line holds that pulse's copy and 255
       burst singles, and the last 5 count in ``DELAY_LINE_DROPS``. Exactly
       one delay later the same pulse comes on blocks 7, 3 and 11, which
       have equal pedestals, no noise and coarse offsets of -1, 0 and +1/64
       sample. Their singles fall one LSB before, at and one LSB after the
       copy, so the first two are dropped and the third is copied. Then the
       last two blocks fire again, and each burst meets the copies of the
       same burst of the first train within about a sample. From the model,
       the test prints how many singles met a full line whose oldest copy
       was one LSB before, at or one LSB after them, and fails if any of the
       three is missing in a phase. ``DELAY_LINE_DROPS`` and every delayed
       record must equal the model, and ``WINDOW_OVERFLOWS`` must stay at the
       model's 0.
     - 5, R10
   * - ``kgl_top_long_stall``
     - 16, 14, 128
     - Pairs one delay (1,024 samples) apart on random blocks, with the
       singles list and snapshots on every block and ``HIGH_WATER`` at 16.
       Twice the link stalls until ``DELAYED`` stops while the model has
       decided further records and at least 4,096 cycles have passed, which
       takes 15,000 to 23,000 cycles. Every record must match the model,
       singles-list entries and snapshots must be dropped and reconciled,
       no single may be lost to buffer space, and the identity must hold.
     - 4
   * - ``kgl_top_delay_backpressure``
     - 16, 14, 128
     - Long link backpressure while the delay line fills. The link is
       stalled from the start of the traffic to instant 2,500. Blocks 8 to 15
       fire together every 26 instants and pair with no block, so the line
       of 1,024 samples overflows while the merge still runs. Four bursts of
       four pairs on blocks 0 to 7 give 112 prompt records, which fill the
       prompt queue and stop the merge. A probe burst of three pairs follows
       before the first copy is due, and a control burst of two pairs about
       300 instants later, each with an echo on the same blocks one delay
       later. Their singles and the last flood singles wait in the stopped
       merge, and the model's merge is held from its 64th prompt record until
       the link opens. When the merge resumes, the probe singles find 256
       copies due at or after their own time and are dropped, so their echo
       pairs with nothing, while the control singles find room and their echo
       gives delayed records. Reservations of 11 entries on the flood blocks
       and a pool of 40 for the pair blocks keep every single in the buffer
       wherever the chip's merge stops. The stream and every counter,
       ``DELAY_LINE_DROPS`` included, must equal the model, the model must
       drop singles that waited in the held merge, no block may lose a
       single to buffer space, and the identity must hold.
     -
   * - ``kgl_top_window_overflow``
     - 16, 14, 128
     - Four events on block 0, each a slow pulse (rise 2.0 samples), a small
       pulse below the arrival threshold 16 samples later and a fast pulse
       8.5 samples after that, with d = 8, K = 128, ``m1`` = 6 and
       ``WINDOW`` at 255. Walk entries and fine offsets (crystals chosen
       through the position table) sit at their limits, so the two singles
       of an event come 497/64 sample apart and the second one overflows.
       Blocks 1 and 2 pair with the first single, block 3 with the second.
       All pairs on seed 1, kill all on seed 2. Records and every counter
       must equal the model, which must count overflows, and the identity
       must hold with the small pulses left out.
     -
   * - ``kgl_top_holdoff32``
     - 32, 16, 512
     - 32 blocks at the longest hold-off (192 instants) with pairs: no single
       is late, counters against the model and the identity.
     - 3
   * - ``kgl_top_sweep_small``
     - 4, 12, 64
     - The chain test at the small corner of the parameters.
     -
   * - ``kgl_top_sweep_mid``
     - 16, 13, 256
     - The chain test at 13-bit samples and merge depth 256, the values
       between the corners that no other build takes. It runs at 16 blocks
       because at 8 blocks the C++ of the Verilator build came to two files
       of about 100 MB each, which took over half an hour to compile.
     -
   * - ``kgl_top_snapshot``
     - 16, 14, 128
     - Snapshots of every block compared with the model, with PRE from 0,
       POST beyond the hold-off, prescale 0 to 3, a clamped ``PRE + POST``,
       one-word snapshots that reach the limit of 16 waiting during link
       stalls, and one block with snapshots off, while blocks 2 and 3 get a
       second pulse inside the CFT delay (d = 8). Then target 3 with two
       weight sets and a third set of mixed snapshot lengths, where no single
       may be lost behind the snapshot traffic.
     - 6, R3
   * - ``kgl_top_isolation``
     - 16, 14, 128
     - Target 4: block 6 flooded at 20 M pulses/s against a run with block
       6 quiet. The singles of the other blocks and their prompt and delayed
       records among themselves must be identical in both runs.
     -
   * - ``kgl_top_reconfig``
     - 32, 12, 64
     - A commit of new hold-off and baseline settings on block 5 while its
       singles wait in the buffer, against a run that writes the same shadows
       without the commit. Two bursts of pairs on blocks 6 to 31 and a stalled
       link fill the prompt queue, so the coincidence unit stops, and it holds
       the merge once its window ring is full. That depends on the traffic and
       comes before the commit on seeds 1 and 2 but only after the apply on
       seed 4. Block 5 gets four pulses 32 instants apart during the stall. The
       first comes at an instant drawn from the seed, 136 to 232 instants
       before the commit is written, so the pulses meet the other blocks'
       traffic differently on each seed. Even at the earliest, the last three
       are younger than the merge horizon at the apply, so they wait in the
       buffer through the commit and the apply. At least three singles of block
       5 must be accepted from the first pulse to the commit, because a random
       pulse of the block can pile up with one of the four. They must leave
       after the link resumes exactly as the model formed them under the old
       settings, with none of them dropped. The other blocks must be identical
       in both runs, and block 5 must meet the identity. The 48-bit count wraps
       during the traffic, with pairs placed one instant apart around it, and
       the run must report a prompt and a delayed record whose two times lie on
       both sides of the wrap.
     - R12
   * - ``kgl_top_counters``
     - 16, 14, 128
     - Overrange samples on every enabled block, stuck channels on four blocks
       (with different counts on three), hits whose energy sum is 0 or less
       (double MWD without its second decay, with its own gap and length on two
       blocks), hits on disabled crystals, snapshot drops and a tag error, each
       produced on purpose, and traffic on four disabled blocks that must count
       nothing. In the second of two phases a commit is in flight on three
       blocks, one of them with a new stuck limit. Every per-block counter is
       read over APB while the run bit is still set after the first phase and
       at the end, and compared with the model (``SNAPSHOT_DROP`` and
       ``SINGLES_LIST_DROP`` by the sums the specification defines).
     -
   * - ``kgl_top_overload``
     - 16, 14, 128
     - The shared singles buffer with ``RESERVED`` and ``CAP`` set per
       block. A block at 2 M pulses/s against a token bucket of about 690 k
       singles/s must lose singles to admission and admit more than its
       depth, as the model has it. The link is then stalled and four bursts
       fill both coincidence queues, so the merge stops. With the merge
       stopped every buffer outcome follows from the charge rule, and each
       phase is compared with the model (held by the test) and with the rule
       worked out in the test: a capped block keeps exactly its cap, a block
       that lowers its reservation and cap by a commit while it holds 10
       singles keeps them and is refused at its new cap, the pool grows by
       the whole change and the pool taker gets exactly the free pool, then
       the overflow blocks keep only their reservations while the protected
       block loses nothing. After the backlog drains, a second stall checks
       that the lowered reservation holds again. At the end the accounting
       identity, ``LOSS`` against its parts and no late single on every
       block. A known failure since the cascade port was added (see the
       README).
     -
   * - ``kgl_top_overload_unsynced``
     - 16, 14, 128
     - ``kgl_top_overload`` without its sync (``+unsynced``), so the commit
       of the changed block meets its lane in the phase that reset left.
       A known failure, as ``kgl_top_overload``.
     - R9
   * - ``kgl_top_late``
     - 32, 16, 512
     - The longest hold-off with the coarse offset of every block at -8
       samples, and walk entries and fine offsets at -2 samples on four
       blocks, with pairs on every block and bursts that end the hold-off of
       all blocks within a few instants. No single may be late, and
       counters, stream and identity must match the model.
     - 3
   * - ``kgl_top_channels``
     - 16, 14, 128
     - Every channel with its own gain (12,000 to 24,000, where 16,384 is
       1.0), decay constant (``INV_TAU1`` within 1,500 of the matched 13,059)
       and threshold, and double MWD on every third block with a second decay
       of its own per channel (``INV_TAU2`` 0 to 3,000), all drawn from the
       seed. Pulses and pairs on every block, compared hit by hit, single by
       single and record by record with the model, and the identity.
     -
   * - ``kgl_top_reject``
     - 16, 14, 128
     - Pile-up rejected on the even blocks and flagged on the odd ones, with
       a second pulse 9 to 18 instants after two arrivals in five, beyond the
       pulse-pair resolution and inside the hold-off. Stream, counters and
       identity against the model. No delivered single of a rejecting block
       may carry the pile-up flag, every flagging block must deliver flagged
       singles, and every block must count pile-up.
     -
   * - ``kgl_top_frame_counts``
     - 16, 14, 128
     - Frames every 1,500 instants with pairs on every block and token
       buckets on blocks 2 and 5. The ``ACCEPTED`` of each block in a mark
       must lie between its delivered singles more than 257 samples before
       the boundary and those before the boundary, ``DEAD_TIME`` may not
       exceed the counts since the run started, and no count may fall from
       one mark to the next. Then, with the chip quiet and the run bit still
       set, the next two marks must carry ``ACCEPTED``, ``PILEUP``, ``LOSS``
       and ``DEAD_TIME`` exactly as the registers read them.
     -
   * - ``kgl_top_list_shares``
     - 16, 14, 128
     - Coincidences and frame marks off, and the link paced by the test at
       one beat every few cycles. First the singles list alone with weights
       1 to 8 on the eight even blocks, out of index order, and pulses at
       300 k/s per unit of weight, three times each block's share, for 24
       whole cycles of rounds. Then weights 17, 255, 0 and 1 on blocks 1, 6,
       10 and 13 with pulses every 27 instants, which keep even the block
       at 255 backlogged, for 8 whole cycles of rounds. The cycle length and
       visit order come from the model. Every block must drop list entries,
       its share must be within 5% of its weight share (the bound of target
       3), ``ACCEPTED`` must equal its delivered singles plus
       ``SINGLES_LIST_DROP``, and for every pair of blocks ``n_a * w_b -
       n_b * w_a`` over every stretch of the run must stay within the
       model's bound ``w_min * (w_max - w_min + 1)``. Then 32-word snapshots
       on every block with ``QUANTUM_SNAPSHOT`` at 192 and
       ``QUANTUM_SINGLES`` at 64, where the singles list must take 64/256 of
       the delivered beats within 5%.
     - R19
   * - ``kgl_top_snapshot_weights``
     - 16, 14, 128
     - The task of ``kgl_top_list_shares`` with ``+snapshot_weights``:
       snapshot weights 0, 255, 1 and 17 on blocks 3, 5, 8 and 12 with
       packets of 3, 33, 3 and 17 beats and pulses every 27 instants, for 30
       rounds. Each block's share of the snapshot beats must be within 5% of
       its weight share, and for every pair of blocks the beats must stay
       within the model's bound from deficits of 0 to ``8 * w + 32``.
     - R19
   * - ``kgl_top_accuracy``
     - 16, 14, 128
     - Target 1 through the whole chip. The isolated-pulse sweep from 5% to
       95% of full scale runs on block 0 (115 pulses), whose raw codes are
       recorded from before its enable, and the record checker writes every
       hit that matches the model with its arrival. ``kgl_accuracy.py`` then
       compares these hits bit for bit with its fixed-point chain and
       measures the CFT time error and the energy error against its
       double-precision chain.
     -
   * - ``kgl_top_random``
     - 16, 14, 128
     - A legal value of every register that software can set, drawn from the
       seed: every per-block and per-channel setting, the walk, position and
       calibration tables of one to three blocks, the coincidence, egress and
       frame settings, the sync value and the lane skews. A field sits at an
       end of its range or anywhere in it now and then, and otherwise in a
       range where the block gives hits. Every block gets pulses at a rate of
       its own (20 k/s to 3 M/s) with its own noise, a second pulse on some
       arrivals for pile-up, random pairs near the prompt or the delayed
       window, bursts of pairs near the other one, and on some seeds clipped
       pulses. The link changes between its profiles at random, and runs at
       full rate while the model holds 20 records not yet delivered, so no
       coincidence queue fills and the merge never stops. One or two commits
       of newly drawn shadow settings go to one to four blocks mid-run. Hits,
       singles, records and counters are compared with the model, and every
       register written is read back. The specification leaves free which
       singles a block loses at its limit and in which cycle a single is
       released, and the model cannot follow a stopped merge. The draws
       therefore keep every block below its reservation and cap (or refuse
       all its singles with both at 0), the high-water mark at 48 or below
       and frames at least 34 instants apart, and a commit never changes a
       block's singles-list bit. At the end the lanes carry their
       pedestals alone, and a stuck count or status that the model changes
       while the counters are read is left out. ``+positive_thresholds``
       draws the largest threshold in place of each negative one.
     - R18
   * - ``kgl_top_cascade_union``
     - 16, 14, 128
     - Both generators run on one seed, so a block and its twin on the other
       chip see the same pulses and pair at equal times, except on the
       blocks whose coarse offset moves them by 20/64 or 7/64 sample, and
       both chips own pairs across the ring. The odd blocks of chip 1 also
       get arrivals of their own. Each run is synced to 2,500 instants
       before the 48-bit wrap. Three runs take all pairs, kill all with an
       energy window, and highest energy with one pair of twins excluded
       through ``CASC_PAIR_MAP``. The links have a latency of 100 cycles on
       seed 1 and of 30 to 100 cycles with short stalls on seed 2. Each
       chip's records and counters must equal its model's, each direction
       must balance with every loss counter at 0, ``CASC_TX_SINGLES`` must
       equal the singles the blocks accepted and the numbers on the link,
       the settings digests must equal the models', and the identity must
       hold.
     -
   * - ``kgl_top_cascade_alternate``
     - 16, 14, 128
     - Singles of the two chips in strict alternation, 7 samples apart, at
       8 M singles/s per chip. Every block pulses once in 224 samples with a
       fixed amplitude and position, and the lanes are delayed so that the
       blocks of the two chips take turns. Records, counters and the balance
       as in the union test, and the identity with pile-up as the only loss.
     - C1
   * - ``kgl_top_cascade_disabled``
     - 16, 14, 128
     - ENABLE set on chip 0 alone, then on chip 1 alone, then on neither,
       under all pairs, because a chip that times out withholds every
       candidate under the other policies. The enabled chip must show
       TIMEOUT, send singles and keep ``CASC_TX_DROP``, ``CASC_RX_LATE``,
       ``CASC_RX_LOST`` and ``CASC_PAIR_LOST`` at 0. The disabled chip must
       send no beat and count every packet delivered to it in
       ``CASC_RX_ERROR``. With both disabled no beat crosses a link. Records,
       counters and the identity against the models.
     - C1
   * - ``kgl_top_cascade_small``
     - 4, 12, 64
     - The union test on chips of 4 blocks.
     -
   * - ``kgl_top_cascade_large``
     - 32, 16, 512
     - The union test on chips of 32 blocks, a ring of 64.
     -
   * - ``kgl_top_cascade_stall``
     - 16, 14, 128
     - At ``CASC_SLACK`` 255, chip 0's output stream stalls for 8,000
       cycles, then its cascade output is held at the link for three times
       the slack, and then the link from chip 0 is held at its far end until
       the traffic stops, so chip 1 sees a silent peer. Under all pairs on
       each chip's own view. Chip 1 must show TIMEOUT in both holds and no
       SPLIT, and it must count late or lost singles but lose none of its
       own singles to buffer space or lateness. Each direction must balance,
       the counters must agree with the links, no candidate may be withheld,
       and the identity and the ring order must hold.
     - C1, C4
   * - ``kgl_top_cascade_errors``
     - 16, 14, 128
     - Bit errors at 3,000 per million beats on both links, and in each of
       six rounds one more flipped bit per link, one cut packet and one
       joined pair of packets. Under all pairs on each chip's own view. Each
       chip must receive at least one damaged packet and no more than the
       damage allows (one per bit error or join, two per cut). Each direction
       must balance, the counters must agree with the links, SPLIT must stay
       clear, no candidate may be withheld, and the identity and the ring
       order must hold.
     - C2
   * - ``kgl_top_cascade_late_multiple``
     - 16, 14, 128
     - Twins see the same pulses, so every pair has a twin pair on the other
       chip and the four singles form a multiple. Under kill all and then
       highest energy, three times each, chip 0's cascade output is held for
       4,000 cycles and its output stream stalls for 8,000 cycles (cases 5
       and 6 of the cascade model checking). The models stay joined and give
       the records of the whole ring. A chip may report only records that
       the whole ring reports, the records it misses may not exceed
       ``CASC_PAIR_LOST`` plus twice its late and lost singles, ``PROMPTS``
       and ``DELAYED`` must equal its delivered records, no single may be in
       two records across both outputs, and chip 1 must withhold candidates
       under both policies. Each direction must balance, and the counters
       must agree with the links and the ring order hold.
     - C2
   * - ``kgl_top_cascade_slack_edge``
     - 16, 14, 128
     - At ``CASC_SLACK`` 48, 24 stalls of 47, 48 and 49 samples, each
       starting on a sample, at the sending end of each link in turn and
       then at its receiving end, with 150 instants or a little more between
       them. Under all pairs on each chip's own view. Each direction must
       balance, the counters must agree with the links, SPLIT must stay
       clear, no candidate may be withheld, and the identity and the ring
       order must hold.
     - C3, C4
   * - ``kgl_top_cascade_split``
     - 16, 14, 128
     - A healthy run, then another ``COINC_WINDOW`` on chip 1, so the
       digests differ, then both chips at position 0, then a sync taken by
       chip 0 alone, then chip 1 reset in mid-run and enabled again, all
       under all pairs on each chip's own view. Other settings and equal
       positions must set SPLIT on both chips, and each must take none of
       the other's singles and count every one in ``CASC_RX_LOST``, or in
       ``CASC_RX_ERROR`` for a block of its own position. After the lone sync
       chip 0 sees its peer ahead and shows SPLIT, while chip 1 shows
       TIMEOUT and counts every single of chip 0 in ``CASC_RX_LATE``. After
       the reset chip 0 shows TIMEOUT without SPLIT and counts only the
       damaged packets, and chip 1 counts the packets delivered while its
       ENABLE is clear (one more for a packet that the reset cut) and shows
       SPLIT until a sync on both chips. SPLIT must clear each time its cause
       goes, and the healthy runs must count no loss.
     - C5

The build column gives ``NUM_BLOCKS``, ``SAMPLE_WIDTH`` and ``MERGE_DEPTH``,
for the ``kgl_top_cascade_*`` tests the build of each chip. Those tests run
on the two-chip bench on seeds 1 and 2. Every value the requirements name for
the three parameters is built by at least one test in ``make test``: 4, 16
and 32 blocks, 12, 14 and 16-bit samples, and merge depths of 64, 128 and
512.
Review cases 2, R8 and R13 to R17 are covered by the lane tests and case 12
by the synthesis and layout runs, so no top-level test names them. Cases C1
to C5 come from the review of the cascade port. Case C4 is covered only in
part, because no test floods a block on a chip of the ring, so no run checks
that the hold FIFO covers the largest slack at the rated rate plus a flooded
block.

Features at the top level
-------------------------

The table maps each feature of the requirements to the top-level tests that
switch it on and carry its outcome to a check: the model comparison of hits,
singles, records, counters and register reads, the accounting identity, or a
rule that the test works out itself. A test that only passes through a
feature at its reset setting is not named for it. Every feature has such a
test except the counting of a late single, which no legal setting reaches,
and the lines below also name the parts of features that no test runs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Top-level tests
   * - sample lanes with a TDM tag, lock and tag errors
     - every test (lock after each enable), ``kgl_top_time`` and
       ``kgl_top_static`` (lane skew 0 to 3), ``kgl_top_counters`` (tag errors
       counted against the model), ``kgl_top_relock``,
       ``kgl_top_relock_drain``, ``kgl_top_relock_twice``
   * - sync that loads the 48-bit time base
     - ``kgl_top_time`` (loaded count read back and the singles after it
       compared, syncs ignored in a run and with singles in flight),
       ``kgl_top_static``, ``kgl_top_isolation``, ``kgl_top_commit_phase``
       (sync with a skewed lane)
   * - APB4 registers, wait states and ``pslverr``
     - ``kgl_top_reset`` (every error case, reset values), every test (each
       access against the model)
   * - 64-bit AXI4-Stream output
     - every test (held beats, ``tlast``, packet lengths), ``kgl_top_reset_stall``
   * - pedestal per channel
     - every test (the generator's pedestals differ per channel)
   * - gain per channel
     - ``kgl_top_channels``
   * - overrange and stuck-channel detection
     - ``kgl_top_counters`` (flags, ``OVERRANGE`` and ``STUCK_EVENTS`` on
       several blocks), ``kgl_lane_overrange`` (``OVERRANGE`` of completed,
       abandoned and dropped instants and of ignored samples)
   * - MWD with a decay constant per channel
     - ``kgl_top_channels``, every test with the matched decay
   * - single or double MWD per block
     - ``kgl_top_channels`` (double with a second decay per channel),
       ``kgl_top_counters`` (double without it)
   * - trapezoid and protection gap
     - every test (energies against the model), ``kgl_top_counters`` (gap and
       length per block), ``kgl_top_window_overflow``
   * - baseline over hit-free windows
     - every test, ``kgl_top_reconfig`` and ``kgl_top_commit_phase`` (``B``
       changed by a commit)
   * - bipolar CFT, zero-crossing search, 1/64 sample
     - every test (hit times bit for bit), ``kgl_top_snapshot`` and
       ``kgl_top_window_overflow`` (d = 8), ``kgl_top_accuracy``
   * - walk correction table
     - ``kgl_top_chain``, ``kgl_top_late``, ``kgl_top_window_overflow``
   * - trigger, energy pick and pile-up flag
     - every test, ``kgl_top_reject`` (flagged singles delivered)
   * - pile-up reject per block
     - ``kgl_top_reject``
   * - energy sum and Anger position with the reciprocal
     - every test (energy, X and Y of every single), ``kgl_top_counters``
       (sums at or below 0)
   * - 64 x 64 position table per block
     - ``kgl_top_chain``, ``kgl_top_counters``, ``kgl_top_late``,
       ``kgl_top_window_overflow``
   * - per-crystal gain and time offset, disabled crystal
     - ``kgl_top_chain``, ``kgl_top_counters``, ``kgl_top_late`` (offsets at
       their limit)
   * - token-bucket admission
     - ``kgl_top_chain``, ``kgl_top_overload``, ``kgl_top_isolation``,
       ``kgl_top_frame_counts``, ``kgl_top_relock_bucket`` (the bucket at a
       relock), ``kgl_top_relock_twice`` (two relocks 88 to 104 cycles apart)
   * - reserved entries and shared pool
     - ``kgl_top_overload`` and ``kgl_top_overload_unsynced`` (known
       failures, see the README), ``kgl_top_delay_backpressure``,
       ``kgl_top_random``
   * - 16-way merge with a watermark
     - every test (records in merged order against the model),
       ``kgl_top_holdoff32`` (32 blocks)
   * - late single dropped and counted
     - ``kgl_top_late`` and ``kgl_top_holdoff32`` check that ``LATE_DROP``
       stays 0 at the longest paths. No legal setting makes a single late, so
       no test makes the counter count.
   * - prompt and delayed windows, delay up to 1,024 samples
     - ``kgl_top_pairs`` (256), ``kgl_top_backlog``, ``kgl_top_long_stall``
       and ``kgl_top_coinc_loss`` (1,024)
   * - block-pair map
     - ``kgl_top_pairs``, ``kgl_top_coinc_loss``, ``kgl_top_overload``
   * - energy window
     - ``kgl_top_pairs``
   * - all pairs, kill all and highest energy
     - ``kgl_top_pairs`` (prompt and delayed), ``kgl_top_coinc_loss``,
       ``kgl_top_window_overflow``
   * - deficit round robin across the classes by their quanta
     - ``kgl_top_list_shares`` (singles list against snapshots)
   * - waveform snapshots per hit and their per-block weights
     - ``kgl_top_snapshot`` (every snapshot against the model, then target 3),
       ``kgl_top_counters`` (snapshot drops)
   * - per-block weights, singles list
     - ``kgl_top_list_shares`` (weights 1 to 8, and 0, 1, 17 and 255), and
       the unit test ``kgl_egress_singles_sched``, which checks every take
       against a reference of the round rule at 4, 5, 16 and 32 blocks
   * - per-block weights, snapshots
     - ``kgl_top_snapshot`` (target 3, weights 1 to 8),
       ``kgl_top_snapshot_weights`` (weights 0, 1, 17 and 255)
   * - coincidences never displaced by lower classes
     - ``kgl_top_long_stall``, ``kgl_top_snapshot`` (no single lost behind
       snapshots), and ``kgl_egress_chk`` in every test
   * - frame marks that carry counters
     - ``kgl_top_frame_counts``, every test with frames (numbers and
       boundary times against the model)
   * - shadow settings applied per block after its drain
     - ``kgl_top_reconfig``, ``kgl_top_commit_phase``, ``kgl_top_relock`` and
       ``kgl_top_relock_drain`` (frame boundaries every 64 instants),
       ``kgl_top_commit_frame`` (a commit started at a frame boundary at each
       of the four lane phases), ``kgl_top_relock_apply_cycle`` (reads and
       writes around the apply cycle), ``kgl_top_overload``,
       ``kgl_top_counters``
   * - loss, pile-up and dead-time counters per block
     - every test (read at the end against the model), ``kgl_top_counters``
       (read in the run as well), ``kgl_top_drain_relock_early`` (dead time
       of drains that lose and regain the lock)
   * - 4 to 32 blocks, 12 to 16 bits, merge depth 64 to 512
     - ``kgl_top_sweep_small``, ``kgl_top_coinc_quiet_stall4`` and
       ``kgl_top_cascade_small`` (4, 12, 64),
       ``kgl_top_sweep_mid`` (16, 13, 256), ``kgl_top_holdoff32``,
       ``kgl_top_late``, ``kgl_top_coinc_trickle32`` and
       ``kgl_top_cascade_large`` (32, 16, 512), ``kgl_top_reconfig`` (32, 12,
       64), every other test (16, 14, 128). No test builds 15-bit samples.
   * - target 1, timing and energy accuracy
     - ``kgl_top_accuracy``, ``kgl_top_chain`` (sweep bit for bit against the
       model)
   * - target 2, throughput and accounting
     - ``kgl_top_target2``
   * - target 3, fair sharing
     - ``kgl_top_snapshot``
   * - target 4, isolation
     - ``kgl_top_isolation``
   * - timestamp wrap inside a coincidence window
     - ``kgl_top_reconfig`` (a prompt and a delayed record whose two times
       lie on both sides of the wrap are required), ``kgl_top_time`` (the
       wrap inside a run)
   * - equal timestamps from two blocks
     - ``kgl_top_time``
   * - pile-up inside the CFT delay
     - ``kgl_top_snapshot``
   * - a block reconfigured with singles in flight
     - ``kgl_top_reconfig``, ``kgl_top_relock``
   * - long link backpressure while the delayed window fills
     - ``kgl_top_backlog``, ``kgl_top_long_stall``,
       ``kgl_top_delay_backpressure`` (the delay line fills while the link
       holds the merge), ``kgl_top_coinc_trickle``
   * - reset in mid-traffic and an access in the first cycle after it
     - ``kgl_top_reset`` (random backpressure), ``kgl_top_reset_stall``
       (packet half sent with ``tready`` low), ``kgl_top_cascade_split`` (one
       chip of a ring reset in mid-run). The chip has one reset.
   * - merged stream in order, every single consumed or counted, every pair
       once
     - every test (rising times per block, the singles-list reconciliation,
       records against the model)
   * - cascade port between two chips, from the requirements' later work
     - the ``kgl_top_cascade_*`` tests (records of both chips against the
       joined models, the counter balance and the link faults), and the unit
       tests ``kgl_cascade_link``, ``kgl_cascade_ring``, ``kgl_ctrl_casc`` and
       ``kgl_coinc`` (ownership and the gap rule)

Snapshots and targets 3 and 4
-----------------------------

The checker compares every snapshot packet with the model's, block by block
and in order. The model predicts every snapshot the lane takes, but it cannot
know the free space of a block's packet buffer, so a snapshot the chip drops
for space is skipped in the comparison. At the end of a run ``SNAPSHOT_DROP``
must equal the model's own drops plus the snapshots that were skipped.

Target 3 runs every block at 500 k pulses/s (250 k/s Poisson and the rest
in pairs between random blocks) with snapshots of 32 words of every hit, on
the 10 Gb/s link. The requirement holds only while every block has a
snapshot waiting, so frame marks every 100 instants take about a quarter of
the link. The block with the largest weight share then still offers about
1.4 times the snapshots its share can carry. The shares are counted from
3,000 instants after the start until the block with the smallest weight has
delivered the required number. The two weight sets are block 0 at 3 and the
others at 2, and weights 1 to 8 over blocks 0 to 7 and again over blocks 8 to
15. A third set gives the even blocks 3-word snapshots at weight 1 and the
odd blocks 32-word snapshots at weight 8, because the round robin shares
beats, and only packets of different lengths show a wrong charge per packet.
Each block's share of the delivered snapshot beats must be within 5% of its
share of the weights (ratio 0.95 to 1.05), every block must have dropped
snapshots, and no block may lose a single to buffer space or lateness.

Target 4 floods block 6 with Poisson pulses at 20 M/s. The generator keeps
that block's pulses 4 instants apart instead of 8 (``resolution.6=4``), so
a pulse that comes closer is moved back to 4 instants after the previous
one. The block's own counts are compared with the model only, because
pulses closer than R can merge into one arrival. Its pulses end with the
traffic (``until.6``), so the run can stop. A token bucket of about 300 k
singles/s holds the block. The other fifteen blocks carry 500 k pulses/s
each, 200 k/s of them in pairs among themselves, and must meet the identity.
Every block draws its pulses from its own random streams, so both runs give
the other blocks the same samples.

The isolation and reconfiguration tests load the time base only after the
blocks have settled. A sync accepted during the drain that follows a commit
to disabled blocks is covered by ``kgl_top_static``, which syncs right after
enabling the blocks.

Lane testbench
--------------

``tb_kgl_lane`` runs one ``kgl_lane`` against the C model without the rest of
the chip. It stands in for the controller the way ``kgl_ctrl`` works. A
``COMMIT`` write reaches the model in the cycle it completes, and
``ctrl_lane_commit`` is offered from the next commit slot until the lane
acknowledges it. Every hit record is compared with the model bit for bit,
and at the end of each case the event counts, the stuck and baseline status
and the state trace must agree.

The state trace has no tolerance. The bench follows the model's lock from the
stimulus and rebuilds the state of every instant as the specification gives
it, so a block is busy from a + 1 to a + Heff - 1 and a drain starts with its
deciding instant. From the display delays in the lane design (Status and
events) it predicts the cycle in which ``lane_ctrl_state`` must show each
change, and the lane must show it in exactly that cycle. A lane that loses its
lock in a drain by instants before the apply cycle shows drain up to the
clear, and unlocked from 19 cycles after the sample that meets the clear,
unless that sample locks the lane again. A lock lost in the apply cycle or later shows 19
cycles after the sample that broke it, like any other. An instant that a tag
error abandons adds no state to the trace, so a hit lost in a + 1 never shows
busy and one lost in a + Heff shows busy up to the loss.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Test
     - Seeds
     - Covers
   * - ``kgl_lane``
     - 1
     - The directed cases, 14-bit samples. Target 1 runs the same build
       with ``+suite=sweep``.
   * - ``kgl_lane_random``
     - 1 to 8
     - Random settings, Poisson pulses at 0.1 to 3 M/s and lane skew, with a
       tag error, a commit or a start near the 48-bit wrap on some seeds.
   * - ``kgl_lane_w12``, ``kgl_lane_w16``
     - 1
     - The random case with 12 and 16-bit samples.
   * - ``kgl_lane_commit_error``
     - 1
     - A tag error in the cycles after a commit is acknowledged, and one
       while a busy block waits to drain.
   * - ``kgl_lane_drain_lock``
     - 1
     - A lock lost in the deciding instant and in instants D + 1, D + 16,
       D + 26, D + 27 and D + 31 of a drain, in every slot, at lane skews 0
       to 3, for an idle and a busy block. The samples come back at the
       first or second tag 0 after the apply, or 8 instants after the error.
       The dead time of every round is checked against the Reconfiguration
       rule.
   * - ``kgl_lane_early_relock``
     - 1
     - An idle block that drains by instants from D loses its lock in
       instant D + 1, D + 2 or D + 3, in every slot (valid low or a wrong
       tag), and its samples come back at the start of a later instant up
       to D + 6, at lane skews 0 to 3. The relock can then come before the
       block stage reaches D. The dead time of every drain, the drain
       instants received plus the steps while unlocked and the settle, is
       checked on the lane and in the model against the Reconfiguration
       rule, and the model's tag errors must equal the rounds.
   * - ``kgl_lane_sync_commit``
     - 1
     - A commit written with a sync accepted in phase 0 to 3 of the same
       instant, loading the count the next step would bring, to a disabled
       and to an idle block at lane skews 0 to 3, and a second such sync
       inside the drain by the time base. The count at the apply and the
       deciding instant are checked against the specification.
   * - ``kgl_lane_edges``
     - 1
     - Rare lane paths: a relock 1 to 3 instants after a tag error in the
       deciding instant of a drain by the time base, at lane skews 0 to 3, a
       tag error in each slot of instant a + Heff, a stuck run past the
       16-bit counter at the largest ``STUCK_LIMIT``, snapshots read back
       word by word with ``PRE`` = ``POST`` = 0 and with 4 and 12, and
       arrivals in the last drain instants and the first instant after the
       apply.
   * - ``kgl_lane_relock_start``
     - 1
     - A commit written while the lane is unlocked, with the lane locking
       again one instant before, at or after the start step, and to the
       cycle 4, 2 and 1 cycles before, in and 1, 2 and 4 cycles after it, at
       lane skews 0 to 3. A lane unlocked at the start step that locks one
       step later and loses the lock again in drain instant 8, in every slot,
       back inside the drain or after the apply. A lock lost and regained in
       the 16 cycles before the start step, and a lock lost 6 cycles before
       it while idle and while in settle.
   * - ``kgl_lane_relock_run``
     - 1
     - A lane unlocked at the start step that locks again one step later and
       stays locked to the apply, or loses the lock again 8 instants after
       the relock, while the run bit is clear for 4 to 7 cycles from each
       slot of a relocked drain instant, at lane skews 0 to 3. A pulse
       arrives in the first drain instant whose channel 3 sees the run bit
       clear, or in the one before. The dead time of every drain is worked
       out in the bench from the Reconfiguration rule and must equal the
       model's, and the lane's dead time of every round must equal the
       model's.
   * - ``kgl_lane_relock_apply``
     - 1
     - A lane unlocked at the start step that locks again one step later, or
       on the last tag 0 before the apply, and stays locked, at lane skews 0
       to 3. With the lane's tag 0 off the step cycles the apply cuts an
       instant. A pulse arrives in the instant that holds the apply cycle or
       in the one before, and in one round valid is low from the apply cycle
       for an instant, which must count no tag error. The drain losses and
       the dead time of every round are checked as above.
   * - ``kgl_lane_relock_clear``
     - 1
     - A drain by instants from D that loses its lock in instant D + 8 and
       locks again on a tag 0 in cycle t0(D) + 124 to t0(D) + 129, the lane's
       samples held back 0 to 3 cycles in the gap to bring its tag 0 there,
       at lane skews 0 to 3. A pulse arrives in the first or second instant
       after the relock, or none does, and one more after the settle. The
       first settle instant (from the first tag 0 at or after t0(D) + 128)
       and, without the early pulse, the dead time are checked against the
       Reconfiguration rule, and the lane's dead time of every round must
       equal the model's.
   * - ``kgl_lane_second_commit``
     - 1
     - A commit to an idle block and a second one written 8 instants into
       its drain, with the shadow changed after the first apply, at lane
       skews 0 to 3. The second commit must be taken at the first instant
       ``n`` whose instant ``n - 5`` is idle, found from the settle length,
       with a pulse arriving at ``n - 1`` (a hit under the first settings,
       then the drain), at ``n`` (a drain loss) or none.
   * - ``kgl_lane_sync_drain``
     - 1
     - A locked, idle block that takes a commit and loses its lock at the
       start step or in channel 3 of the deciding instant, so that it drains
       by the time base, at lane skews 0 to 3. A sync is accepted in every
       cycle from the start step to 20 cycles after the loss, in each phase
       5, 9 or 13 cycles before the start step, and in each phase in the
       middle of the drain. A busy block that took a commit loses its lock
       inside the hit or in instant a + Heff, with a sync in each phase 24
       cycles later. ``SYNC_VALUE`` brings the next count, keeps the count or
       jumps ahead, and the run bit is clear only around the sync. The apply
       cycle and the dead time of every drain are worked out in the bench
       from the Reconfiguration rule and must equal the model's, the lane's
       dead time of every round must equal the model's, and a pulse after
       the settle checks the loaded count.
   * - ``kgl_lane_clear_tag_error``
     - 1
     - A drain by instants from D that loses its lock in instant D + 8 and
       locks again 1 to 3 cycles out of phase, on the last tag 0 before
       t0(D) + 128 or one instant earlier, at lane skews 0 to 3. A tag error
       (valid low, or a wrong tag other than 0) comes in slot 1, 2 or 3 of
       the instant that the clear drops, before or after t0(D) + 128. The
       tag errors (only one before the clear counts), the first settle
       instant and the dead time are checked against the Reconfiguration
       rule, and the lane's dead time of every round must equal the model's.
   * - ``kgl_lane_relock_lost``
     - 1
     - A drain by instants from D that loses its lock in instant D + 8,
       locks again 0 to 3 cycles out of phase 16 or 29 instants into the
       drain, and loses the lock again in slot 1, 2 or 3 of its first
       instant after the relock or of its last drain instant, at lane skews
       0 to 3. The samples come back at the next tag 0 or after the clear.
       The first settle instant and the dead time are checked as above.
   * - ``kgl_lane_clear_sample``
     - 1
     - The sample that meets the clear of a drain by instants from D in
       cycle t0(D) + 128, at lane skews 0 to 3. A lane that kept its lock, or
       that lost it in instant D + 8 and locked again in phase on the last
       tag 0 before that cycle or one instant earlier, finds a valid tag 0,
       valid low, a wrong tag, or its samples held back 1 to 3 cycles there.
       Without a valid tag 0 it must wait for the next one without a tag
       error. A lane that locked again 1 to 3 cycles out of phase, on the
       last tag 0 before the clear or one instant earlier, has its samples
       moved back into phase there, so a valid tag 0 meets it inside an
       instant. That instant is dropped without an outcome, dead time or tag
       error, and the tag 0 starts the settle. A pulse arrives in the last
       instant that starts before the clear, or none does, and one more after
       the settle. The tag errors, the first settle instant and, without the
       early pulse, the dead time are checked against the Reconfiguration
       rule, and the lane's tag errors, dead time and first settle cycle of
       every round must equal the model's.
   * - ``kgl_lane_overrange``
     - 1
     - Overrange codes (0 and full scale) at lane skews 0 to 3, with channel
       3 at gain 0 so that its codes leave the filters alone. They come in
       idle instants on 1 to 4 channels (one with the run bit clear), on
       channel 3 at a - 1, a, p and p + 1 of a hit, in an instant that a
       tag error in each slot abandons (the samples going on unlocked or
       held invalid, idle or with a hit open), in drain and settle instants,
       in a drain instant lost to a tag error and its invalid gap, in the
       instant that the clear at t0(D) + 128 drops from a lane that locked
       again 1 to 3 cycles out of phase, in the drain instant after such a
       relock, and on a disabled block (before the enable, after a disabling
       drain and through the drain by the time base that enables it again).
       In every round the bench counts the codes of completed instants and
       the model's ``OVERRANGE`` must equal that count, the lane's must
       equal the model's, and the model's flag of each hit with a code on
       channel 3 must be set exactly when the code lies from a to p.
   * - ``kgl_lane_abandoned_display``
     - 1
     - A tag error (a wrong tag, or valid low) in each slot of an instant
       whose state the block decided one instant ahead, at lane skews 0 to 3:
       instant a + 1 of a hit opened by full-scale codes at a, instant
       a + Heff of a hit with and without a commit taken while busy, and the
       first idle instant after a settle. The state trace must show none of
       these states, and the drain losses, tag errors and hit count are
       checked against the specification.
   * - ``kgl_lane_clear_stuck``
     - 1
     - All four channels stuck, then an apply that disables the block and one
       that finds the lane unlocked (valid held low from the instant before
       the commit to past the apply), at lane skews 0 to 3. The stuck
       channels of ``BLK_STATUS`` must be clear after each apply, in the lane
       and in the model.
   * - ``kgl_lane_stuck_abandoned``
     - 1
     - Every channel holds its code with ``STUCK_LIMIT`` 12, and a tag error
       (a wrong tag, or valid low) falls in each slot of the instant in which
       all four reach the limit, of the instant after those entries, and of
       the relock instant after all four were stuck, at lane skews 0 to 3.
       Inside the invalid gap after each error the model's ``STUCK_EVENTS``
       must have grown by 0, 4 and 0 and its stuck channels must read 0,
       all four and 0, and the lane's count and stuck channels must equal
       the model's.

These directed cases cover the arrival rule, the hit flags and pile-up:

.. list-table::
   :header-rows: 1
   :widths: 28 56 16

   * - Case
     - Covers
     - Review cases
   * - ``pairs_m_single``, ``pairs_m_double``
     - Pairs whose second pulse starts m - 4 to m + 4 instants after the
       first, with sizes 1:1, 4:1 and 1:4. Each pair must give exactly two
       arrival outcomes.
     - R7
   * - ``double_lobe_16_16``, ``double_lobe_8_24``
     - Nine isolated double-MWD pulses from 10% to 90% of full scale with no
       pile-up count. The double-MWD hold-off cases also expect exactly one.
     - R8
   * - ``pair_spacing``
     - Pairs 4 to 8 instants apart at four sample phases. It prints the
       smallest spacing from which every pair gives two arrivals.
     -
   * - ``pileup_cft_delay_4``, ``pileup_cft_delay_8``
     - A second edge 2 to d - 1 instants after the first, inside the CFT
       delay, in all three size ratios.
     -
   * - ``flags_stuck``
     - A channel that becomes stuck from 2 instants before to 2 after the
       arrival, and a stuck channel with the largest energy, which must not
       time its hit.
     -
   * - ``flags_overrange``
     - Code 0 on one channel ending around the arrival or starting around
       the energy pick p.
     -
   * - ``flags_after_reset``
     - The first hits after three resets, with a channel stuck since the
       lock and a saturating pulse.
     -
   * - ``commit_skew_0`` to ``commit_skew_3``
     - Commits in idle and busy with the lane skewed by 0 to 3 cycles, so
       the deciding channel 3 falls in each of the cycles S + 3 to S + 6.
     -

With the generator's pulse shape (rise 0.7 and decay 4.5 instants), noise of
2 codes and an arrival threshold of 150, ``pair_spacing`` measures 6 instants
for sizes 1:1 and 4:1 and 5 instants for 1:4. At 4 instants, as on the
flooded block of target 4, only 2 of the 12 pairs give two arrivals.

Unit tests
----------

The shared building blocks, the merge and the egress singles scheduler have
unit tests of their own in ``dv/unit/``, and each runs on seeds 1 to 3 in
``make test``. One testbench instantiates every size listed, so a single
build checks them all.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Sizes
   * - ``kgl_fifo``
     - depth 1, 4, 5 and 16, widths 1 to 70
   * - ``kgl_skid``
     - width 1 and 100
   * - ``kgl_rr_arb``
     - 2, 5, 16 and 32 requesters
   * - ``kgl_reset_sync``
     - 2 and 3 stages
   * - ``kgl_ram_1r1w``
     - 16 x 8, 100 x 40 and 64 x 64 as flops, and five sizes from
       32 x 138 to 512 x 40 tiled from the macros
   * - ``kgl_ram_1rw``
     - 64 x 8 and 256 x 16 as flops, and six sizes from
       512 x 9 to 1024 x 20 tiled from the macros
   * - ``kgl_merge``
     - 16 and 5 blocks
   * - ``kgl_egress_singles_sched``
     - 4, 5, 16 and 32 blocks

Cascade unit tests
------------------

The cascade port has three unit tests of its own, and the coincidence unit
test now runs on ring streams. Each runs on seeds 1 to 3 in ``make test``,
and the checkers of the cascade units (``kgl_cascade_send_chk``,
``kgl_cascade_receive_chk`` and ``kgl_cascade_ring_chk``) are bound in every
build. The numbered cases in the last column are those of the cascade model
checking.

.. list-table::
   :header-rows: 1
   :widths: 18 12 46 24

   * - Test
     - Builds
     - Covers
     - Review cases
   * - ``kgl_cascade_link``
     - 16 and 32 blocks
     - One ``kgl_cascade_send`` and one ``kgl_cascade_receive`` of the other
       position (which alternates with the seed), joined by a link model
       with a latency of 2 to 40 cycles, random stalls on both sides and, in
       the error phases, a flipped bit, a flipped ``tlast`` or a lost beat in
       8% of the packets. A merge model releases singles below the sender's
       horizon, with ties, and a progress below every single still to come.
       The send side is checked against the packet rules: the handshake, two
       beats with a good check code, START first after reset or ENABLE and
       only until a single is numbered, a progress packet within 68 ready
       cycles with the digest, position and IDLE bit of its start, every
       released single sent under its number with its fields or dropped only
       with 16 in the send FIFO, and a progress below every single still
       waiting that never falls and never passes the merge progress. The
       receive side is checked cycle by cycle against a reference of the
       receive rules: ``s_casc_tready``, the FIFO head, ``Pr``, ``S``, each
       gap, the ``CASC_RX_ERROR`` and ``CASC_RX_LOST`` events, SPLIT and
       PEER_IDLE. The phases bring receiver backpressure that must drop
       singles, foreign blocks, another digest, an equal position and a
       sender 40 samples ahead (each must set SPLIT and clear it again),
       three restarts, a reset of each side in mid-traffic and ENABLE clear
       on each side. A last segment from a fresh ENABLE must balance exactly
       after draining, and the run fails if any of these cases did not
       occur.
     - C2, C5, case 3
   * - ``kgl_cascade_ring``
     - 16 blocks
     - ``kgl_cascade_ring`` against a reference of the ring merge rules. The
       bench stands in for the merge, whose progress can lag by three cycles
       or cover a single released in the same cycle, and for the peer, its
       link (latency, lost packets, a progress packet every 64 cycles) and
       the receive side (a FIFO of 16, ``Pr``, ``S`` and lost-run gaps). In
       every cycle the ring stream must rise in (time, global block) and
       stay above the ring progress, local singles must leave in release
       order and remote ones as the FIFO head with their pop and event, a
       late drop must lie at or below the F of its stage 0 cycle, the ring
       progress may not fall or cover a held local single, no single may
       wait more than 6 cycles once its rule lets it go, TIMEOUT must follow
       the rule, and every span the ring progress crossed (lost run, late
       single, time-out) must lie in one gap entry, which must go within 4
       cycles of its expiry. Random runs cover both positions, lost packets,
       link stalls, a silent peer, a stalled output, a held merge, a fast
       time base, heavy load, the count wrap, and ENABLE clear or toggled.
       Directed cases cover the time-out entry that follows F (case 5), a
       late single behind a stalled ring merge (case 6), a single that a
       covering progress overtakes in the FIFO (case 4), five lost runs in a
       table of four, a lost progress packet, expiry, 48 local singles one
       every two cycles (case 9), a progress that covers a single released
       in the same cycle (cases 1 and 8), remote singles that reach the head
       near F while the time base steps every cycle (case 7), late heads
       (case 2), restarts that move the time base back and a reset in
       mid-traffic.
     - C1, C2, C3, cases 1, 2 and 4 to 9
   * - ``kgl_ctrl_casc``
     - 4, 16 and 32 blocks
     - ``kgl_ctrl`` over APB and at its cascade ports against a register
       model: reset values, absent addresses, misaligned, read-only and
       partial-strobe accesses, ``CASC_SLACK`` values from 0 to 255 and with
       bits above the field (below 48 refused), ``CASC_STATUS``, the
       run-static rule under the run bit and under a busy chip,
       ``CASC_PAIR_MAP`` in place of ``PAIR_MAP`` while ENABLE is set, the
       settings digest after random writes against a reference CRC that is
       itself checked on "123456789" (the digest may never show a value that
       no settings state had), counter events several per cycle and the wrap
       of ``CASC_RX_LOST`` and ``CASC_PAIR_LOST``, the sync rule with and
       without ENABLE against PEER_IDLE, idle and the run bit (restart pulse
       and loaded count), the idle bit for the peer, ``SYNCS_IGNORED``, and a
       reset in the middle of a digest pass followed by reads.
     - C4, C5
   * - ``kgl_coinc``
     - 16 and 5 blocks
     - The reference sorter now takes a ring of 2 x ``NUM_BLOCKS`` blocks,
       ownership and a gap table driven by the bench, whose entries can grow
       with the progress and are forgotten at their expiry. New segments
       check ownership at both positions by hand, the gap rule by hand (a
       prompt pair withheld by a late single's gap and a delayed pair by a
       gap shifted by the delay, both reported under all pairs), random ring
       streams at both positions under every policy with pairs across the
       chips removed from the map and random stalls, gaps of every kind under
       every policy with stalled outputs (withheld only under kill all and
       highest energy), delay-line drops and window overflows counted for
       own singles only, and a full gap table with the cascade off, which
       withholds nothing. Five blocks put the ring boundary off a power of
       two, and the single-chip segments that need more blocks run at 16
       only.
     - C2

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Test
   * - APB access whose setup phase is the first cycle after reset
     - ``kgl_top_reset``
   * - APB access pending when reset ends
     - ``kgl_top_reset``
   * - every ``pslverr`` case of the register section
     - ``kgl_top_reset``, ``kgl_top_static``
   * - reset with a packet in flight and ``tready`` low
     - ``kgl_top_reset_stall``
   * - lane skew of 0, 1, 2 and 3 cycles
     - ``kgl_top_time``, ``kgl_top_static``
   * - sync accepted, ignored in a run, ignored with singles in flight
     - ``kgl_top_time``
   * - 48-bit wrap inside a coincidence window
     - ``kgl_top_time``, ``kgl_top_reconfig``
   * - equal times from two blocks
     - ``kgl_top_time``
   * - each policy with candidates killed
     - ``kgl_top_pairs``
   * - pair excluded by the pair map, single outside the energy window
     - ``kgl_top_pairs``
   * - delayed record with a negative time difference
     - ``kgl_top_pairs``
   * - coincidence queue full with the link stalled
     - ``kgl_top_backlog``
   * - delayed queue full after 4,096 cycles of link stall
     - ``kgl_top_long_stall``
   * - delay line full, with its oldest copy one LSB before, at and one LSB
       after a new single
     - ``kgl_top_coinc_loss``
   * - window overflow, two singles of one block within 2 x ``WINDOW``
     - ``kgl_top_window_overflow``
   * - singles-list entry dropped at the egress
     - ``kgl_top_target2``
   * - disabled crystal, hit with a negative channel energy
     - ``kgl_top_chain``, ``kgl_top_pairs``
   * - effective hold-off of 192 instants
     - ``kgl_top_holdoff32``
   * - frame marks merged and sent
     - ``kgl_top_pairs``, ``kgl_top_backlog``
   * - snapshot with PRE 0, POST beyond the hold-off, prescale, clamped length
     - ``kgl_top_snapshot``
   * - snapshot refused for packet buffer space
     - ``kgl_top_snapshot``
   * - second pulse inside the CFT delay
     - ``kgl_top_snapshot``
   * - commit with singles of the block in the buffer
     - ``kgl_top_reconfig``
   * - block flooded at 20 M pulses/s
     - ``kgl_top_isolation``
   * - singles list advanced to round ``r + 1``, returned to round 1, and a
       take at weight 255 in a round above 200
     - ``kgl_egress_singles_sched``, ``kgl_top_list_shares``
   * - snapshot round held by a block in flight
     - ``kgl_top_snapshot``
   * - sync accepted with the cascade on, sync ignored while the peer is not
       idle
     - ``kgl_ctrl_casc``, the two-chip tests (accepted)
   * - send FIFO drop, progress packet that passes a waiting single, lost
       run, SPLIT set
     - ``kgl_cascade_link``, ``kgl_top_cascade_split`` (SPLIT)
   * - receive FIFO full
     - no test is known to reach it (a known miss, see the README)
   * - late drop, time-out while a remote progress is held
     - ``kgl_cascade_ring``, ``kgl_top_cascade_split``,
       ``kgl_top_cascade_stall`` (time-out)
   * - gap table full, gap expiry, both FIFO heads at equal times
     - ``kgl_cascade_ring``, ``kgl_top_cascade_union`` (equal times)
   * - hold FIFO full
     - no test aims at it yet

Coverage
--------

Every simulation build carries Verilator line, branch and cover property
points (``--coverage-line --coverage-user``), and each run writes its data
next to its log (``seed1.dat`` for seed 1). ``make coverage`` merges the data
of the first seed's run (seed 1 for all but ``kgl_top_coinc_trickle32``)
of every unit, lane, top-level and two-chip test with
``verilator_coverage``, and ``dv/coverage/kgl_coverage.py`` prints one line
per RTL folder and one for the whole of ``rtl/``. The tests of
``KNOWN_FAILS`` are left out, because a failing run stops early and leaves
no data. When ``make test`` runs in the same call, as in CI, the coverage
target takes its runs. Alone, it runs those seeds itself from the same
builds. ``KGL_COVERAGE=0`` builds without the points, as the planted faults
do, and a build is redone whenever its options change. A line or branch counts as hit when any instance in any
build reaches it, so the figures count source lines, not instances. Branches
are the arms of every ``if``, ``case`` and ``?:`` that Verilator instruments.
The cover properties are in ``dv/checkers/kgl_*_cov.sv``, bound by
``dv/checkers/kgl_cov_bind.sv``, and are left out of lint.

The target fails when lines or branches of ``rtl/`` are below 90%, when a
cover property is never hit or missing from the data, and when a run fails or
leaves no data. A miss named in ``COVERAGE_KNOWN_MISS`` (``lines``,
``branches`` or ``module.label``) is printed as known instead and must be
listed in the README's known issues. ``kgl_coverage.py --misses`` lists every
line and branch that no run reached.

Exclusions
^^^^^^^^^^

``dv/coverage/exclusions`` names each excluded range of lines with a key and
its reason. The key is the first eight hex digits of the SHA-1 of the lines of
the range, each stripped of leading and trailing blanks and joined by
newlines. When an edit moves or changes an excluded line, the key no longer
matches and the coverage target fails, naming the key the lines give now.
The range is then checked again and its numbers and key updated. The file
holds 15 ranges (119 lines) of three kinds:

* Constant functions that only compute a ``localparam`` (the macro choice of
  the two RAM wrappers and the reciprocal seed table of ``kgl_build_anger``).
  They run while the design elaborates and never in simulation.
* Function branches that end in ``return``. Verilator 5.052 never counts such
  a branch, however often it runs, as
  ``dv/tests/cases/verilator_return_coverage.sv`` shows in 23 lines. Once a
  function assigns its result instead of returning, its exclusion can go.
* Arms that no legal state or request reaches: the default arms of two reset
  state machines, the walk table and absent block requests at the block
  builder's tables (the APB slave answers them with ``pslverr``), and the
  default arm of the block builder's event decode in the counters.

A feature that no test reaches is never excluded.

Cover properties
^^^^^^^^^^^^^^^^

Every cover point of the table above is one or more cover properties, and the
lane cases add a few of their own. The Hit column gives the tests whose
coverage run hit the property.

No per-test result of a coverage run since the cascade port came in is
recorded here. Those runs miss the two properties of ``COVERAGE_KNOWN_MISS``
(see the README), and the Hit column of each says so. For the other
properties of the port (those of ``kgl_cascade_cov`` and the three new ones
of the controller) the Hit column names the tests whose code drives the
case, and says "not yet known" where only the traffic decides.
``c_sync_accepted`` has changed its meaning, because with ENABLE set a sync is
now accepted only while PEER_IDLE is set. Its tests were measured before that
change on single chips with ENABLE clear, where both meanings agree.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Property
     - Cover point
     - Hit
   * - ``kgl_top_cov.c_apb_first_cycle``
     - APB access whose setup phase is the first cycle after reset
     - ``kgl_top_reset``
   * - ``kgl_top_cov.c_apb_pending_at_reset_end``
     - APB access pending when reset ends
     - ``kgl_top_reset``
   * - ``kgl_ctrl_apb_cov.c_error_misaligned``
     - ``pslverr`` for ``paddr[1:0]`` other than 0
     - ``kgl_top_reset``
   * - ``kgl_ctrl_apb_cov.c_error_block_range``
     - ``pslverr`` for a block at or above ``NUM_BLOCKS``
     - ``kgl_top_reset``
   * - ``kgl_ctrl_apb_cov.c_error_unmapped``
     - ``pslverr`` for an address outside the map
     - ``kgl_top_reset``
   * - ``kgl_ctrl_apb_cov.c_error_read_only``
     - ``pslverr`` for a write to a read-only register
     - ``kgl_top_reset``
   * - ``kgl_ctrl_apb_cov.c_error_strobe``
     - ``pslverr`` for a write with ``pstrb`` other than ``4'b1111``
     - ``kgl_top_reset``
   * - ``kgl_ctrl_apb_cov.c_error_run_static``
     - ``pslverr`` for a run-static write while running or not idle
     - ``kgl_top_static``
   * - ``kgl_ctrl_apb_cov.c_error_coinc_setting``
     - ``pslverr`` for an illegal ``COINC_DELAY`` or ``COINC_WINDOW``
     - ``kgl_top_reset``
   * - ``kgl_ctrl_apb_cov.c_error_casc_slack``
     - ``pslverr`` for a ``CASC_SLACK`` below 48
     - ``kgl_ctrl_casc``, ``kgl_top_reset``
   * - ``kgl_ctrl_apb_cov.c_error_table_range``
     - ``pslverr`` for a ``TABLE_DATA`` access out of range
     - ``kgl_top_reset``
   * - ``kgl_top_cov.c_reset_in_packet_stalled``
     - reset with a packet in flight and ``tready`` low
     - ``kgl_top_reset_stall``
   * - ``kgl_top_cov.c_lane_skew_0`` to ``c_lane_skew_3``
     - lane skew of 0, 1, 2 and 3 cycles against lane 0
     - ``kgl_top_static``, ``kgl_top_time``
   * - ``kgl_ctrl_cov.c_sync_accepted``
     - sync accepted (with ENABLE set, only while PEER_IDLE is set)
     - ``kgl_top_isolation``, ``kgl_top_reconfig`` and 2 more, measured
       before the change
   * - ``kgl_ctrl_cov.c_sync_accepted_cascade``
     - sync accepted with ENABLE set
     - ``kgl_ctrl_casc``, every two-chip test but
       ``kgl_top_cascade_disabled``
   * - ``kgl_ctrl_cov.c_sync_ignored_peer_busy``
     - sync ignored with ENABLE set and PEER_IDLE clear, the chip idle and
       the run bit clear
     - ``kgl_ctrl_casc``
   * - ``kgl_ctrl_cov.c_sync_ignored_in_run``
     - sync ignored in a run
     - ``kgl_top_time``
   * - ``kgl_ctrl_cov.c_sync_ignored_not_idle``
     - sync ignored with singles in flight
     - ``kgl_top_time``
   * - ``kgl_top_cov.c_prompt_across_wrap``
     - 48-bit wrap inside a prompt window
     - ``kgl_top_reconfig``
   * - ``kgl_top_cov.c_delayed_across_wrap``
     - 48-bit wrap inside a delayed window
     - ``kgl_top_reconfig``
   * - ``kgl_top_cov.c_equal_times``
     - equal times from two blocks, one after the other in merged order
     - ``kgl_top_backlog``, ``kgl_top_holdoff32`` and 9 more
   * - ``kgl_top_cov.c_killed_kill_all``
     - candidates killed under kill all
     - ``kgl_top_pairs``
   * - ``kgl_top_cov.c_killed_highest``
     - candidates killed under highest energy
     - ``kgl_top_pairs``
   * - ``kgl_top_cov.c_pair_map_excluded``
     - two singles within the window whose blocks the pair map excludes
     - ``kgl_top_pairs``
   * - ``kgl_top_cov.c_energy_outside_window``
     - single outside the energy window
     - ``kgl_top_pairs``
   * - ``kgl_top_cov.c_delayed_negative_difference``
     - delayed record with a negative time difference
     - ``kgl_top_backlog``, ``kgl_top_holdoff32`` and 7 more
   * - ``kgl_top_cov.c_prompt_queue_full_stalled``
     - prompt queue full with the link stalled
     - ``kgl_top_backlog``, ``kgl_top_reconfig``
   * - ``kgl_top_cov.c_delayed_queue_full_long_stall``
     - delayed queue full after 4,096 cycles of link stall
     - ``kgl_top_long_stall``
   * - ``kgl_coinc_cov.c_delay_full_oldest_before``,
       ``c_delay_full_oldest_equal`` and ``c_delay_full_oldest_after``
     - an original leaving the two-way merge into a full delay line whose
       oldest copy is one LSB before, at or one LSB after it (for one LSB
       before, the copy that left the full line just ahead of it)
     - hit in the coverage run that the README gives, tests not recorded
       (``kgl_top_coinc_loss`` places these cases)
   * - ``kgl_top_cov.c_merge_held_long_stall``
     - merge held by the coincidence unit after 4,096 cycles of link stall
     - not hit in the coverage runs (a known miss, see the README)
   * - ``kgl_top_cov.c_singles_list_drop``
     - singles-list entry dropped at the egress
     - ``kgl_top_counters``, ``kgl_top_snapshot`` and 1 more
   * - ``kgl_top_cov.c_crystal_disabled``
     - disabled crystal
     - ``kgl_top_chain``, ``kgl_top_counters`` and 1 more
   * - ``kgl_top_cov.c_hit_negative_channel``
     - hit with a negative channel energy
     - ``kgl_top_backlog``, ``kgl_top_counters`` and 8 more
   * - ``kgl_hitdet_cov.c_holdoff_longest``
     - hit opened with an effective hold-off of 192 instants
     - ``kgl_top_holdoff32``
   * - ``kgl_ctrl_frame_cov.c_frame_mark_merged``
     - frame boundary merged into a queued mark
     - ``kgl_top_backlog``
   * - ``kgl_ctrl_cov.c_frame_mark_sent``
     - frame mark sent
     - ``kgl_top_backlog``, ``kgl_top_chain`` and 3 more
   * - ``kgl_snapshot_cov.c_snapshot_pre_zero``
     - snapshot with PRE 0
     - ``kgl_lane_edges``, ``kgl_top_snapshot``
   * - ``kgl_snapshot_cov.c_snapshot_post_beyond_holdoff``
     - snapshot with POST beyond the hold-off
     - ``kgl_lane_edges``, ``kgl_top_counters`` and 1 more
   * - ``kgl_snapshot_cov.c_snapshot_prescaled_out``
     - hit skipped by the snapshot prescaler
     - ``kgl_top_snapshot``
   * - ``kgl_snapshot_cov.c_snapshot_longest``
     - snapshot of 32 words, where a clamped ``PRE + POST`` lands
     - ``kgl_top_snapshot``
   * - ``kgl_snapshot_cov.c_snapshot_no_room``
     - snapshot refused for packet buffer space
     - ``kgl_top_counters``, ``kgl_top_snapshot``
   * - ``kgl_snapshot_cov.c_snapshot_queue_limit``
     - snapshot refused at the limit of 16 waiting
     - ``kgl_top_snapshot``
   * - ``kgl_hitdet_cov.c_pileup_in_cft_delay``
     - second pulse inside the CFT delay
     - ``kgl_lane``, ``kgl_top_snapshot``
   * - ``kgl_top_cov.c_commit_block_buffered``
     - commit acknowledged while the block has singles in the buffer
     - ``kgl_top_reconfig``
   * - ``kgl_top_cov.c_commit_coinc_busy``
     - commit acknowledged while the coincidence unit holds singles
     - ``kgl_top_reconfig``
   * - ``kgl_top_cov.c_block_flooded``
     - 6 or more arrivals of one block in 64 instants (about 10 M/s)
     - ``kgl_top_isolation``
   * - ``kgl_top_cov.c_admission_drop``
     - single refused by the token bucket
     - ``kgl_top_chain``, ``kgl_top_isolation`` and 1 more
   * - ``kgl_lane_cov.c_hit_stuck``
     - hit flagged stuck
     - ``kgl_lane``, ``kgl_lane_edges`` and 1 more
   * - ``kgl_lane_cov.c_hit_overrange``
     - hit flagged overrange
     - ``kgl_lane``, ``kgl_top_counters``
   * - ``kgl_lane_cov.c_hit_pileup_flagged``
     - hit flagged pile-up with pile-up reject off
     - ``kgl_lane``, ``kgl_top_backlog`` and 10 more
   * - ``kgl_lane_cov.c_hit_double_mwd``
     - hit with double MWD
     - ``kgl_lane``, ``kgl_top_counters``
   * - ``kgl_hitdet_cov.c_pileup_double_mwd``
     - pile-up arrival with double MWD
     - ``kgl_lane``, ``kgl_top_counters``
   * - ``kgl_hitdet_cov.c_drain_arrival``
     - arrival during a drain or settle
     - ``kgl_lane``, ``kgl_lane_random`` and 4 more
   * - ``kgl_lane_cov.c_drain_loss``
     - hit lost to a drain
     - ``kgl_lane``, ``kgl_lane_commit_error`` and 6 more
   * - ``kgl_lane_cov.c_tag_error``
     - lane tag error
     - ``kgl_lane``, ``kgl_lane_commit_error`` and 3 more
   * - ``kgl_lane_cov.c_no_time``
     - hit without a CFT time
     - ``kgl_lane``, ``kgl_top_isolation`` and 1 more
   * - ``kgl_egress_singles_sched_cov.c_singles_round_next``
     - singles-list take that advances to round ``r + 1``
     - ``kgl_egress_singles_sched``, ``kgl_top_list_shares``
   * - ``kgl_egress_singles_sched_cov.c_singles_round_first``
     - singles-list take that returns to round 1 from a later round
     - ``kgl_egress_singles_sched``, ``kgl_top_list_shares``
   * - ``kgl_egress_singles_sched_cov.c_singles_heaviest_late``
     - singles-list take of a block at weight 255 in a round above 200
     - ``kgl_egress_singles_sched``, ``kgl_top_list_shares``
   * - ``kgl_egress_snap_sched_cov.c_snap_round_held``
     - snapshot round due but held by a block in flight with 33 beats of
       deficit or more
     - ``kgl_top_list_shares``, ``kgl_top_snapshot``
   * - ``kgl_cascade_cov.c_send_drop``
     - single not sent because the send FIFO was full
     - ``kgl_cascade_link``
   * - ``kgl_cascade_cov.c_progress_passes_single``
     - progress packet started while singles wait in the send FIFO
     - ``kgl_cascade_link``
   * - ``kgl_cascade_cov.c_split_set``
     - SPLIT set
     - ``kgl_cascade_link``, ``kgl_top_cascade_split``
   * - ``kgl_cascade_cov.c_lost_run``
     - gap of a lost run, opened with its count (a single dropped under
       SPLIT opens none)
     - ``kgl_cascade_link``
   * - ``kgl_cascade_cov.c_receive_full``
     - receive FIFO full (16 singles)
     - not hit in the coverage runs (a known miss, see the README)
   * - ``kgl_cascade_cov.c_late_drop``
     - remote single dropped as late
     - ``kgl_cascade_ring``, ``kgl_top_cascade_split``
   * - ``kgl_cascade_cov.c_timeout``
     - time-out while a remote progress is held, so F has passed ``Pr``
     - ``kgl_cascade_ring``, ``kgl_top_cascade_stall``,
       ``kgl_top_cascade_split``, ``kgl_top_cascade_late_multiple``
   * - ``kgl_cascade_cov.c_gap_full_merge``
     - new gap merged into the newest entry of a full gap table
     - ``kgl_cascade_ring``
   * - ``kgl_cascade_cov.c_gap_expiry``
     - gap entry forgotten once the ring progress has passed its end plus
       ``64*DELAY + 3*WINDOW``
     - ``kgl_cascade_ring``
   * - ``kgl_cascade_cov.c_equal_heads``
     - hold FIFO and receive FIFO heads with equal times in the same stage 1
       cycle
     - ``kgl_cascade_ring``, ``kgl_top_cascade_union``
   * - ``kgl_cascade_cov.c_hold_full``
     - single offered by the merge while the hold FIFO is full
     - not yet known


Measured coverage
^^^^^^^^^^^^^^^^^

The figures below were recorded with commit 670d5a9, when ``make test`` held
29 tests (8 unit, 8 lane and 13 top-level). Every one of them was built with
coverage and run once on seed 1, with the commands that ``make coverage``
uses, and every run passed. The README gives the figures of the latest
recorded ``make coverage``. The RTL of three files (``kgl_hitdet``,
``kgl_lane`` and ``kgl_ctrl_time``) changed between those builds, so for each
of them only the builds of its most common version were counted. Counting every build instead
gives 99.4% of lines and 98.6% of branches.

.. list-table::
   :header-rows: 1

   * - Folder
     - Lines hit
     - Lines
     - Branches hit
     - Branches
   * - ``rtl/common``
     - 89 of 89
     - 100.0%
     - 40 of 40
     - 100.0%
   * - ``rtl/core``
     - 1,327 of 1,331
     - 99.7%
     - 450 of 456
     - 98.7%
   * - ``rtl/ctrl``
     - 642 of 651
     - 98.6%
     - 172 of 176
     - 97.7%
   * - ``rtl/lane``
     - 998 of 1,002
     - 99.6%
     - 330 of 332
     - 99.4%
   * - ``rtl/macros``
     - 12 of 12
     - 100.0%
     - 10 of 10
     - 100.0%
   * - ``rtl/``
     - 3,068 of 3,085
     - 99.4%
     - 1,002 of 1,014
     - 98.8%

52 of the 55 cover properties were hit. ``c_delayed_queue_full_long_stall``
was hit later, in a coverage build of ``kgl_top_long_stall`` and
``kgl_top_coinc_loss`` alone on seed 1, which the figures here do not
include. ``kgl_top_coinc_loss`` also reaches the ``DELAY_LINE_DROPS`` line of
``kgl_ctrl_counters`` there. ``c_commit_block_buffered`` was hit later as
well, by ``kgl_top_reconfig`` in a coverage run of its own on seed 1. The
lines and branches that no run reached are these. Their line and branch
numbers are those of the files at commit 670d5a9, not of the current ones.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Feature
     - Where
     - Stimulus that would reach it
   * - singles buffer full, and reservations that fill the whole buffer
     - ``kgl_admit`` lines 333-334, ``kgl_admit_buffer`` branch 327,
       ``kgl_ctrl_block`` lines 179-181
     - ``RESERVED`` and ``CAP`` set on some blocks, the merge held by a long
       link stall at full rate
   * - two singles or counter events of one block in consecutive cycles
     - ``kgl_admit`` lines 221-222, ``kgl_ctrl_event_bank`` branch 78
     - two hits of one block queued in the block builder, which may not be
       reachable
   * - a ``TABLE_DATA`` access that waits for a free table cycle
     - ``kgl_build_tables`` branches 313 and 331
     - table accesses to a block that carries traffic
   * - a quantum or a singles weight of 0
     - ``kgl_egress_class_sched`` branch 151, ``kgl_egress_singles_sched``
       branch 69, ``kgl_ctrl_regs`` lines 148-149
     - ``QUANTUM`` and a block weight written as 0
   * - ``WINDOW_OVERFLOWS``
     - ``kgl_ctrl_counters`` line 270
     - two singles of one block within 2 x ``WINDOW``, which only
       ``kgl_top_window_overflow`` gives (see below). That test is newer than
       the figures here
   * - lock found again before a timed drain shows
     - ``kgl_hitdet`` lines 524-528
     - a tag error that starts a timed drain, with the lock back within two
       cycles of the drain's first time base step
   * - an arrival whose instant belongs to the previous configuration
     - ``kgl_hitdet`` branch 567
     - an arrival in the instants around an apply
   * - ``PRE + POST`` of 0 at the controller
     - ``kgl_ctrl_block`` lines 328-329
     - ``SNAP_PRE`` and ``SNAP_POST`` of 0 on a block with snapshots on
   * - a visited class that neither sends nor leaves, a block word with no
       writable field
     - ``kgl_egress_class_sched`` branch 175, ``kgl_ctrl_block`` line 206
     - none known, possibly unreachable

``WINDOW_OVERFLOWS`` counts a single that comes within 2 x ``WINDOW`` (at
most 510/64 sample) of its block's previous single. Hits of one block open at
least 24 instants apart (1,536/64 sample), and the walk and fine offsets can
bring two singles at most 510/64 sample closer than that, so the crossings
must make up at least another 516/64. A crossing at instant ``n`` needs
``y[n - d] > 0``, and a lone pulse of the generator gives its first nonzero
``y`` at most 2 instants before its arrival, because ``A`` peaks within two
instants of the start. With the search ending at ``a + d + 3``, a lone pulse
crosses between 321/64 and 704/64 sample after its arrival at d = 8, and two
lone pulses differ by at most 383/64. On the model, rise times of 0.05 to
4.4 samples, heights of 5% to 95%, K from 8 to 255 and arrival thresholds
from 50 to 6,400 (``m1`` = 12) gave 333/64 to 704/64, so no two singles of
lone pulses came closer than 751/64 sample. A small pulse below the arrival
threshold, at least 8 instants before a fast pulse, raises ``y`` d instants
ahead of it. That pulse then crosses in its own arrival instant, 8 to 9
instants earlier than alone.
``kgl_top_window_overflow`` uses this, and ``kgl_top_coinc_loss`` checks
that bursts of every block at 45 M singles/s leave the counter at the
model's 0.

The coverage builds of that measurement, one per test and a second build of
everything, took 8,300 s of wall time in all (40 s for a small unit to 1,224 s
for the 32-block top level) and the runs 920 s, two at a time on a shared
8-core machine under a load of about 18. The coverage data now comes from the
runs of ``make test`` (see CI time below).

Running
-------

``make test`` runs every test on its seeds with a short target-2 run of
2,000 singles. ``make targets`` runs target 2 at full length (10,000 singles
by default, ``TARGET2_SINGLES`` and ``TARGET2_SEEDS`` change it) and prints
the measured figures next to the required ones. A run that fails to meet a
target fails. ``make target3`` runs the two target 3 weight sets of
``kgl_top_snapshot`` (``+shares_only +weight_set=N``) until every block has
delivered 1,000 snapshots (``TARGET3_SNAPSHOTS``), where ``make test`` stops
at 50. ``make target4`` floods for 200,000 instants
(``TARGET4_INSTANTS``), where ``make test`` floods for 12,000.

A failing run can be repeated with ``+trace_hits``, which prints every hit of
the model as the record checker pairs it with the chip's, and ``+stream_messages=N`` lifts the limit on
printed stream mismatches. ``+generator=KEY=VALUE`` adds a generator option,
for example ``+generator=sigma=0`` to remove the noise.

CI time
-------

``.ci/run`` installs SciPy and runs ``make -k lint test elab formal coverage
mutants`` with ``JOBS`` set to the number of cores. Nearly all of its time
goes into Verilator builds. A top-level build at 16 blocks compiles about 33
MB of C++ and takes about 275 s of CPU time, and the 32-block builds take
longer, while a top-level run takes 4 to 233 s of CPU time. So every
top-level, two-chip and lane configuration is built once and shared by its
tests, the coverage data is taken from the runs of ``make test``, and each
planted fault builds only the configuration of its own test. ``make test``
builds 23 times (5 top-level, 3 two-chip, 3 lane and 12 unit configurations),
``make coverage`` builds nothing, and ``make mutants`` builds once per row
that runs a test (37 rows) and runs 4 proofs. The times below were taken when
``make test`` built 15 times (4 top-level, 3 lane and 8 unit configurations)
and 26 rows ran a test. Before that, the tests built 30 times and the coverage
target built all 30 again.

Coverage slows a top-level run by 1.25 to 1.8 times in CPU time (about 1.45
for most tests, measured against the same runs without it). The runs of
``make test`` took 916 s of CPU time with coverage, so the points cost them
about 290 s. That is about one 16-block top-level build, and a separate
coverage pass would have added 15 builds and 29 runs, so we keep the points in
every simulation build.

The table gives the wall time of each target of ``.ci/run`` in fresh clones
with an empty ``HOME`` on an 8-core machine, taken from the times at which
each target wrote its summary. The first column is the earlier structure, one
target at a time with ``JOBS=4`` on commit 4778814 while a layout and other
builds loaded the machine (its test target was stopped after 47 minutes,
with 25 of its 30 builds done). The two runs of the current structure were
made on commits 9618cb2 and 6cdfa1d with ``JOBS=8``. No layout ran then, but
a gate-level synthesis with two cores ran beside the first, and its
netlist flattening and gate-level build beside the second. The 4-block
build did not compile on 9618cb2, so the two runs of ``kgl_top_sweep_small``
are missing from that column.

.. list-table::
   :header-rows: 1

   * - Target
     - Before (4778814)
     - 9618cb2
     - 6cdfa1d
   * - ``lint`` with the SciPy install
     - 25 s
     - 23 s
     - 31 s
   * - ``test``
     - more than 47 min (stopped)
     - 8.4 min (78 passed, 2 not built)
     - 12.3 min (80 passed)
   * - ``elab``
     - not measured
     - 20 s
     - 26 s
   * - ``formal``
     - not measured
     - 3.4 min (15 proofs)
     - 5.0 min (15 proofs)
   * - ``coverage``
     - not measured (30 builds and 29 runs)
     - 1 s
     - 1 s
   * - ``mutants``
     - not measured
     - 13.7 min (26 killed, 4 proved)
     - 13.0 min (26 killed, 4 proved)
   * - whole ``.ci/run``
     - not measured
     - 26.2 min
     - 31.3 min (passes)

We have not measured a machine with 2 cores, where the planted faults, each
of which builds its own copy of a test configuration, would take most of the
time.

Results
-------

The nine tests in the table below were run on seeds 1 and 2, at the length
that ``make test`` runs them, on a build whose commit was not recorded. The
figures were recorded with commit ecfdc77.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed 1
     - Seed 2
     - Records matched by the record checker (seed 1)
   * - ``kgl_top_reset``
     - pass
     - pass
     - 399 hits, 399 singles
   * - ``kgl_top_chain``
     - pass
     - pass
     - 76 hits, 72 singles (59 delivered, block 15 loses singles to
       admission)
   * - ``kgl_top_pairs``
     - pass
     - pass
     - 1,036 hits, 1,036 singles
   * - ``kgl_top_time``
     - pass
     - pass
     - 82 hits, 82 singles
   * - ``kgl_top_static``
     - pass
     - pass
     - 606 hits, 606 singles (two runs)
   * - ``kgl_top_target2``
     - pass
     - pass
     - 3,059 hits, 3,059 singles
   * - ``kgl_top_backlog``
     - pass
     - pass
     - 964 hits, 964 singles
   * - ``kgl_top_holdoff32``
     - pass
     - pass
     - 271 hits, 271 singles
   * - ``kgl_top_sweep_small``
     - pass
     - pass
     - 76 hits, 68 singles (59 delivered)

Target 2 at full length (``make targets``, 10,000 singles) gave these
figures on commit 7ecc618, whose RTL is that of release 1.0.

.. list-table::
   :header-rows: 1

   * - Figure
     - Requirement
     - Seed 1
     - Seed 2
   * - pulses and measured rate, 10 Gb/s link
     - 8 M/s, 500 k/s per block
     - 11,668 in 1.471 ms, 7.93 M/s, 458 to 522 k/s per block
     - 11,690 in 1.431 ms, 8.17 M/s, 482 to 549 k/s per block
   * - accepted singles, 10 Gb/s link
     - at least 10,000
     - 10,541 (1,127 pile-up)
     - 10,486 (1,204 pile-up)
   * - losses other than pile-up, both links
     - 0
     - 0
     - 0
   * - pulses not accounted for, both links
     - 0
     - 0
     - 0
   * - throttled link, delivered singles-list packets plus
       ``SINGLES_LIST_DROP`` against ``ACCEPTED``
     - equal
     - 3,633 + 931 = 4,564
     - 3,687 + 828 = 4,515

The snapshot and isolation tests pass on seed 1 and the reconfiguration
test on seeds 1 and 2, at the length that ``make test`` runs them. The full
target runs gave these figures, also on commit 7ecc618.

.. list-table::
   :header-rows: 1

   * - Figure
     - Requirement
     - Measured
     - Run
   * - largest deviation of a block's snapshot share from its weight share,
       block 0 at 3 and the others at 2
     - at most 5%
     - 0.06% (1,002 to 1,503 snapshots per block in 5.85 ms)
     - ``make target3``
   * - the same, weights 1 to 8 over blocks 0 to 7 and again over 8 to 15
     - at most 5%
     - 0.26% (1,000 to 7,992 snapshots per block in 25.4 ms)
     - ``make target3``
   * - pulse rate on the flooded block, 200,000 instants
     - 20 M/s
     - 20.15 M/s (35,816 pulses)
     - ``make target4``
   * - streams of the other fifteen blocks that differ under the flood
     - none
     - none of 12,038 singles, 3,508 prompt and 1,362 delayed records
     - ``make target4``
   * - counters of the flooded block against the model
     - equal
     - equal (536 accepted, 10,434 pile-up, 642 without a token, 1,944
       without a time)
     - ``make target4``

The tests that the feature table added were run on seeds 1 and 2 at the
length that ``make test`` runs them, and every run passed. The rows of
``kgl_top_list_shares`` and ``kgl_top_snapshot_weights`` are from a build of
commit 2c09856. The others were recorded with commit f41910c, from a build
whose commit was not recorded.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed 1
     - Seed 2
   * - ``kgl_top_channels``
     - 1,580 hits and 1,577 singles matched, 427 prompt and 141 delayed
       records
     - 1,523 hits and 1,493 singles matched, 420 prompt and 128 delayed
       records
   * - ``kgl_top_reject``
     - 1,671 singles, 823 pile-up counts on the rejecting blocks
     - 1,631 singles, 704 pile-up counts on the rejecting blocks
   * - ``kgl_top_frame_counts``
     - 10 marks during the traffic and 2 while quiet
     - the same
   * - ``kgl_top_list_shares``
     - block shares exactly 1.0000 of the weight share in both singles sets
       (weights 1 to 8 over 24 cycles of 36, and 17, 255, 0 and 1 over 8
       cycles of 274), every pair bound reached and none exceeded, the
       singles list at 1.0035 of its quantum share
     - the same, the singles list at 1.0160
   * - ``kgl_top_snapshot_weights``
     - beat shares 0.9998 to 1.0000 of the weight share over 30 rounds of
       2,192 beats, every pair within its bound
     - the same counts (the pulses are periodic)
   * - ``kgl_top_accuracy``
     - 115 hits bit for bit, RMS time error 0.0099 sample, largest energy
       error 0.063%
     - 115 hits bit for bit, 0.0088 sample, 0.051%

Beyond the seeds of ``make test``, the top-level tests were run on further
seeds outside CI, on commit 05737af (before the changes of review rows R16 to
R18). All 154 runs passed: seeds 3 and 4 of every test, seeds 3 to 6 of
``kgl_top_channels``, ``kgl_top_commit_phase``, ``kgl_top_isolation``,
``kgl_top_overload_unsynced``, ``kgl_top_reset`` and
``kgl_top_reset_stall``, and seeds 3 to 14 of ``kgl_top_chain``,
``kgl_top_pairs``, ``kgl_top_static``, ``kgl_top_time``,
``kgl_top_overload``, ``kgl_top_reconfig``, ``kgl_top_counters`` and
``kgl_top_backlog``. Each ran with ``make build/sim/<test>/seed<N>.pass``.

The cascade unit tests and the two-chip tests run in ``make test``, so their
results are counted in the README's CI row. No per-test figures of them are
recorded here.

Formal proofs
-------------

``make formal`` runs every ``.sby`` file in ``dv/formal/`` with SymbiYosys
and the Bitwuzla engine, except ``kgl_cascade_late``, which runs ABC's
``bmc3``. Each proof wraps one unit in a small top module that releases reset
after the first cycle, drives the inputs freely and watches the outputs with
reference logic of its own: a reference queue, tags counted per class or per
block, owner bits for buffer entries, or the last single and the highest
progress handed on. Settings that software writes (reservations, caps, token
depths, quanta, the high-water mark) are free but fixed for the whole trace,
so the solver tries every value.
Yosys takes only one boolean expression per assertion, so every property is
written over registers of the wrapper. The main properties are also
concurrent assertions in the units' bound checkers (see the last table), so
Verilator checks them in every simulation as well.

A proof by k-induction holds at any depth. A bounded proof holds only for the
stated number of cycles from reset, which we chose to keep each run within
a few minutes.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Properties
     - Mode and depth
     - Result
   * - ``kgl_fifo_order_d2``, ``kgl_fifo_order_d5``
     - ``kgl_fifo``, depth 2 and 5, 3-bit words
     - words leave in order and none is lost or repeated, ``count``,
       ``full``, ``empty`` and ``in_ready`` agree, both sides idle in the
       first cycle after reset
     - k-induction, 8 and 14
     - proved
   * - ``kgl_skid_order``
     - ``kgl_skid``, 3-bit words
     - the same, with at most two words held
     - k-induction, 8
     - proved
   * - ``kgl_rr_arb_grant_n5``, ``kgl_rr_arb_grant_n32``
     - ``kgl_rr_arb``, 5 and 32 requesters
     - at most one grant, only to a requester, the right grant index, and a
       requester that holds its request is granted within N accepted grants
     - k-induction, 4
     - proved
   * - ``kgl_admit_buffer``
     - ``kgl_admit_buffer``, 4 blocks, 4 entries
     - an entry is never taken while held and only its owner releases it,
       the entry counts add up, entries held beyond the reservations fit in
       the shared pool, a block below its reservation is never refused, and
       every block that holds singles shows its oldest one (so singles leave
       in order and once each)
     - bounded, 11
     - passed
   * - ``kgl_admit_events``
     - ``kgl_admit``, 4 blocks, 64 entries
     - singles reach the buffer in the order they came, every single gives
       exactly one event 8 cycles later, and the event is ``ACCEPTED``
       exactly when the buffer took the single
     - bounded, 18
     - passed
   * - ``kgl_merge_order``
     - ``kgl_merge``, 4 blocks
     - merged order with ties, each block's singles released once and in
       turn, pops only of visible heads, release below the horizon, progress
       below the offered single
     - bounded, 14
     - passed
   * - ``kgl_coinc_order``
     - prompt ``kgl_coinc_window``, 4 blocks, all pairs
     - records come in stream order of B and then of A (so no pair is
       reported twice), and each record is a candidate: A before B, blocks
       that differ, ``t(B) - t(A)`` from 0 to ``WINDOW`` and equal to the
       time difference field
     - bounded, 20
     - passed
   * - ``kgl_coinc_kill_all``
     - prompt ``kgl_coinc_window``, 4 blocks, kill all, four singles
     - every record is a candidate pair whose singles have one partner each,
       with their fields and time difference, no pair is sent twice, records
       come in stream order of B and then of A, a pair once sent stays owed
       as later singles arrive, and once the window is idle every owed pair
       has been sent and every other candidate counted once as killed
     - bounded, 20
     - passed
   * - ``kgl_coinc_highest``
     - prompt ``kgl_coinc_window``, 4 blocks, highest energy, four singles
     - the same, for pairs whose singles are each other's highest-energy
       partner, the earlier single winning on equal energy
     - bounded, 20
     - passed
   * - ``kgl_coinc_delayed``
     - delayed ``kgl_coinc_window``, 2 blocks, all pairs, three singles and
       their copies
     - every record pairs the copy of A with the original B of a higher
       block, carries A's original time and ``t(B) - t(A) - 64*DELAY`` within
       plus or minus ``WINDOW``, no pair is sent twice, records come in
       stream order of the later item and then of the earlier, and once the
       window is idle every such pair has been sent and nothing was killed
     - bounded, 21
     - passed
   * - ``kgl_egress_queue``
     - ``kgl_egress_coinc_queue``, 4 records
     - records are read in arrival order, ``sched_pending`` and
       ``sched_urgent`` follow the records held, ``in_ready`` stays high
       until the queue is full
     - bounded, 14
     - passed
   * - ``kgl_egress_class``
     - ``kgl_egress_class_sched``, 4 blocks
     - no singles-list or snapshot packet is chosen while a coincidence
       queue is urgent, decisions come only with room, and each decision
       takes one packet of a class that has one, with its length and block
     - k-induction, 4
     - proved
   * - ``kgl_egress_issue``
     - ``kgl_egress_issue``, 4 blocks
     - ``tvalid``, ``tdata`` and ``tlast`` held until ``tready``, every
       header is the next decision with its length, every body beat belongs
       to the packet of the last header, ``tlast`` on the last beat, and
       nothing is sent that was not decided
     - bounded, 16
     - passed
   * - ``kgl_egress_singles``
     - ``kgl_egress_singles_sched``, 4 blocks
     - a take only of a block with a single waiting, and in every cycle in
       which the choice queue has room and a block has one waiting, and while
       a block waits, the other blocks are taken at most the sum of their
       weights (0 counts as 1) before it, with weights that change at any
       cycle and restart the count
     - k-induction, 2
     - proved
   * - ``kgl_cascade_ring_order``
     - ``kgl_cascade_ring``, 16 blocks, ENABLE and position free,
       ``CASC_SLACK`` 48, a receive FIFO of two singles
     - the ring stream rises in (time, global block), and no single leaves
       at or below the ring progress of its own cycle or any ring progress
       handed over before
     - bounded, 11
     - passed
   * - ``kgl_cascade_late``
     - the same
     - a remote single is dropped as late only at or below the F of the
       stage 0 cycle that its decision used, and no remote single at or
       below that F is handed on
     - bounded, 20
     - passed

The results above come from one ``make formal`` with two jobs on a shared
machine under heavy load (a load average near 27 on 8 cores). It took 16
minutes of wall time and 13 minutes of processor time, of which the delayed
window proof took 5.1 (12 minutes of wall time), the merge proof 2.3, the
highest-energy proof 2.1 and the kill-all proof 1.7. That run came before the
cascade port. The coincidence proofs now drive the window with every block
owned and no gap open. Their later runs are counted in the README's row of
``make formal``.

The two cascade proofs are not part of that run. On the shared machine, the
ring order proof reached its depth of 11 in 61 s and the late proof its depth
of 20 in 36 s. Both drive ``kgl_cascade_ring`` from one harness that keeps
the contracts of its sources. The local singles come in ring order with
``P`` below the single on offer, the remote FIFO holds singles in the peer's
order above ``Pr``, and the receive side's gaps last one cycle each. Every
time starts within 8 samples of F and steps by up to 4 samples, which keeps
the solver on small differences while the compares stay 54 bits wide, and
the count starts so that F crosses the wrap of the time a few samples in. The
proofs leave out a sync or a change of ENABLE after reset, the coincidence
settings (window and delay are 0), the contents of the gap table, and a
receive FIFO deeper than two singles. No run of them on a planted fault is
recorded.

Every proof of the units before the cascade port was also run on copies of
its unit with a planted fault (a pointer that skips the wrap, a ready that
ignores the count, a head that skips the RAM refill, a decision taken one
beat early, a scheduler that ignores the urgent flag of the delayed queue,
and others). Every copy failed
its proof except one in the coincidence window, a pair list that never
empties, which the proof does not catch within its 20 cycles. The policy
proofs caught three more faults in ``kgl_coinc_window``: kill all that looks
only at the earlier single's partners, a highest-energy choice that gives a
tie to the later partner, and a delayed window that takes the earlier item
as A. In simulation, ``tb_kgl_coinc`` with the first of these stops on
``a_record_policy``, and with a window that drops the pairs whose A is in
block 1 without counting them it stops on ``a_pairs_complete``.

The egress is proved in four parts. The whole unit at 4 blocks reached only
12 cycles in four minutes, too few to see two packets leave. The queue proof
shows that a queue is urgent exactly when it holds unsent records at or above
``HIGH_WATER``, and the scheduler proof shows that an urgent queue is never
passed by a lower class, which together give the rule of the Classes and
scheduling section of the specification. The issuer proof then covers the
stream rules for any order of decisions, and the singles-list proof the
block rule of that class.

The singles-list proof is not part of that run. Run on its own on a loaded
machine (load average near 15), it took about three minutes. Its weights are
free in every cycle over the whole range of 0 to 255. The wrapper counts, for
every pair of blocks, the takes of one block while the other waits, and
``a_service_due`` bounds that count plus the takes that the round rule still
allows before the waiting block's visit by the weight of the first block.
This per-pair bound is what makes the induction close, and the bound of the
specification is its sum. Two planted faults fail the proof: a search of the
current round that ignores ``next_q`` and a take of round ``r + 1`` that keeps
the round. For each, a bounded run of 14 cycles from reset gives a trace in
which ``a_service_due`` fails.

The buffer proof runs at 4 entries, below the legal ``MERGE_DEPTH`` of 64,
because entries are reused only after all of them have been taken once. At 64
entries the first reuse lies far beyond the depth the solver reaches, while
the logic depends on the depth only through its counter widths. The whole
``kgl_admit`` runs at 64 entries for the event accounting. Its settings never
refill the token buckets, which keeps the refill multipliers constant, so a
bucket with a depth of 1 to 3 drops once its tokens are used up.

The buffer takes the shared pool from the reservations through two
registers, so for two cycles after reset it still uses a pool computed
without them. A single offered in those cycles could take a shared entry that
does not exist. The wrapper therefore starts offers two cycles after reset.
In ``kgl_admit`` no single reaches the buffer before the seventh cycle.

The coincidence proof feeds the prompt window, with a window of half a
sample, a stream in merged order in which every single carries its place in
the stream, and a progress that never passes a single still to come. The
first two records with different B leave in cycle 19, which sets the depth.

The policy proofs drive the same kind of stream from a generator that keeps
every single it offered, and compare the records with a reference that
applies the policy to the candidates among those singles. A record is checked
when it leaves, and every pair already sent is checked again in each later
cycle, so a pair decided before its last partner arrived fails as soon as
the window takes that partner. Once the window reports idle, the pairs sent must be
exactly those the policy owes and the killed count must equal the other
candidates. The delayed proof offers each single's copy at its time plus
one sample, merged with the originals by time, the original first on equal
times, and the reference pairs copies with originals.

These proofs are cut down so that each finishes within about ten minutes on
a loaded machine. A block's singles stay more than twice the window apart in
them. They leave out:

* more than four singles and four blocks, and in the delayed window more
  than three singles and two blocks, where no item can have two partners,
* the pair map and the energy window, which are left fully open,
* window overflows,
* the delay line (``kgl_coinc_delay``) and its merge, because the delayed
  window is fed the merged stream directly,
* the kill-all and highest-energy policies in the delayed window,
* cases that need more cycles than the depth. In the prompt window the first
  record leaves in cycle 17 and the first idle window with a record sent
  comes in cycle 20. A multiple is checked there record by record, but it is
  first seen fully decided and counted as killed in cycle 23, beyond the
  bound. In the delayed window the first record leaves in cycle 18 and the
  first idle window with a record sent comes in cycle 21.

Cover runs of the same wrappers, which ``make formal`` does not run, found
these cycles. The delayed window at four blocks reached only cycle 17 in
five minutes, before its first record, so it runs at two.

In simulation, ``kgl_coinc_chk`` applies the same rules at 16 blocks, with
every setting, all three policies in both windows and the delay line in
front. It judges the singles that entered each window array, so which
singles overflow is left to the testbench's reference model.

The checkers carry these properties as concurrent assertions:

.. list-table::
   :header-rows: 1

   * - Checker
     - Assertions added
   * - ``kgl_fifo_chk``, ``kgl_skid_chk``
     - ``a_data_in_order`` against a reference queue
   * - ``kgl_rr_arb_chk``
     - none (``a_fair`` and the grant shape were already there)
   * - ``kgl_admit_chk``
     - ``release_owner``, ``release_in_order`` (entries per block),
       ``release_once`` (rising release times per block),
       ``shared_within_pool``, ``event_accepted``, and ``never_late`` (no
       ``LATE_DROP`` event, because with legal settings every path from a
       single's time to the buffer fits the latency budget)
   * - ``kgl_coinc_chk``
     - ``a_prompt_once`` (records in merged order of B, then of A), and per
       window ``a_record_policy`` (every record is a pair the policy
       reports, the delayed one in block order), ``a_record_stream_order``,
       ``a_pairs_complete`` (every single has had all its owed pairs, and
       no more, once the window's decided progress has passed it and none
       of its records waits in the output skid), ``a_skid_records`` and
       ``a_report_known``, ``a_enter_order``, ``a_history_room`` and
       ``a_enter_energy``, which keep the check itself sound. A single keeps
       its history entry until it is closed, no open single can still pair
       with it and the newest single is more than the window past it, so a
       record held behind a stopped link does not push out entries that a
       count still needs
   * - ``kgl_egress_chk``
     - ``a_prompt_record`` and ``a_delayed_record`` (every coincidence
       packet carries the next accepted record, beat for beat),
       ``a_coinc_not_displaced``, ``a_singles_service_bound``,
       ``a_singles_take_waiting``, ``a_singles_take_work_conserving``
   * - ``kgl_cascade_ring_chk``
     - the ring order, no single at or below the ring progress, a ring
       progress that never falls outside a restart or the rise of ENABLE,
       a late drop only at or below the F of its stage 0 cycle and no remote
       single handed on at or below it, besides the handshake, the hold FIFO
       bounds and the rules of the receive FIFO pops and events
   * - ``kgl_ring_order_chk`` (two-chip builds)
     - ``a_stream_in_order`` and ``a_single_above_progress`` on the ring
       stream at the input of ``kgl_coinc``

Table writes at reset
^^^^^^^^^^^^^^^^^^^^^

The walk, position and calibration tables have no reset, and an asserting
``rst_n`` reaches the flops at different times within the reset tree's skew.
A reset may let a table write that is under way complete as addressed, or
drop it, but it must never raise a write, move one or change its data.
``make elab`` therefore runs ``syn/table_writes.tcl`` on ``kgl_top`` at 4
blocks, 12-bit samples and merge depth 64. It must find exactly one walk,
one position and one calibration RAM per block (12 at this size), each with
one write port, and any other count stops the check.

The check builds two copies of ``kgl_top`` that start from the same state
and see the same inputs. In the first no reset arrives. In the second the
reset reaches each bit of every flop with an asynchronous reset at a step of
its own, or never, and holds it at its reset value from then on, while the
flop's state still takes D. Yosys ``sat`` then proves over three clock steps
(two edges) that whenever the second copy writes a bit of a table RAM, the
first writes the same bit in the same step, at the same address and with the
same data. The shortest failing case is printed: the flops that the reset
reaches at each step, the flops whose values then differ between the copies,
and the write ports of both. The check also shows that each write enable can
rise at all.

The start state is any state that meets an invariant of the access states of
``kgl_ctrl_apb`` and ``kgl_build_tables``: each state is a flop of its own
and at most one is set in each unit, the block builder is started only when
idle, it is busy only while the APB slave waits for it, and no access is
under way in the first cycle after reset. All these flops are 0 after reset,
which meets the invariant, and the check first proves with ``sat`` that a
step of the design without reset keeps it. The whole check took 5.0 minutes
and at most 0.89 GB of memory on the 8-core build machine (the command that
``make elab`` runs).

The check differs from the rule above in these ways:

- A write that the reset only delays or brings forward fails it, although
  the rule allows it. That is why the valid flops of the block builder's hit
  pipeline (the stage valids of ``kgl_blockbuild`` and ``kgl_build_anger``
  and the lookup valids of ``kgl_build_tables``) get the same reset arrival
  in both copies: clearing one can free a table RAM a cycle or more early
  for a write that waits on the lookup, at the write's own address and data.
  A reset that reaches only those flops is therefore not covered.
- It sees only effects that reach a table RAM within two clock edges.
  Over more edges, what keeps an access that a reset leaves held in its
  access phase from being taken a second time is the design rule that the
  APB slave takes an access only in its setup cycle or in the first cycle
  after reset and that the block builder takes a start only when idle. No
  check follows a reset that far.
- Both copies read the same data from every RAM, whose contents are not
  modelled, and see the same inputs even where their outputs (``pready``,
  for example) differ.

Every other RAM is left out, because reset empties or refills it before
anything reads it. On the present RTL all 12 write ports pass. On the RTL
before the access states were one flop each, the check without the invariant
failed on all 12 (unused state codes partly reset into the decode, issue or
write states, and a write issued early when the reset cleared a lookup), and
on a copy of the present RTL whose walk strobe again decodes the table and
block of the ``TABLE_ADDR`` register, which have a reset, it fails on all four
walk RAMs, as it should.

The lookahead that lets a position or calibration write go a cycle ahead of
its RAM is checked in simulation by ``table_write_alone`` in
``kgl_blockbuild_chk``: no write enable of a block is high in a cycle in which
a lookup of that block reads the same RAM.
