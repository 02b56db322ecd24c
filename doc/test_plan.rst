Top-level test plan
===================

The top-level tests drive the whole chip, ``kgl_top``, from its ports and check
everything that comes out against the C reference model. Each test is its own
Verilator build under ``dv/top/``, with assertions on, random initial state and
fixed seeds. The shared bench in ``dv/top/common/`` holds the parts every test
uses, and ``dv/top/top.mk`` lists the builds for the Makefile.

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
       read data with the model.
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
   * - end of run
     - Clears the run bit, waits until ``STATUS.IDLE`` and the model agree, drains
       the stream, closes the model's checker and reads every counter.

The link profiles are always ready, 10 Gb/s (25 beats in every 72 cycles, as
credit), random ready on top of the link rate, long stalls, and a throttled
link at 2 beats in 72 cycles, which is slower than the singles list at 8 M
singles/s.

Checks
^^^^^^

Prompt and delayed records must match the model packet for packet and in
order. Singles-list packets must match per block and in order, where an entry
the chip dropped is skipped. Frame marks are checked for their structure and
rising numbers. Packets of different classes may come in any order.

Counters read at the end of a run must equal the model's, with these
exceptions. Where the model marks a block's buffer split as uncertain, only
``ACCEPTED + BUFFER_FULL_DROP`` is compared. ``SINGLES_LIST_DROP`` is
reconciled instead: for every block with the singles list on, ``ACCEPTED``
equals the delivered singles-list packets plus ``SINGLES_LIST_DROP``.

The accounting identity is checked against the generator, not the model. The
bench counts every pulse the traffic generator placed on a lane while the run
bit was set, and at the end this count must equal the sum of the outcome
counters of the block. A lane is handed back to the quiet generator only in a
gap of at least 48 instants after its last pulse, so no pulse is cut.

A watchdog ends a hung run, every wait for idle has a limit, and a run passes
only when it prints ``PASS`` with no error.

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
     - Register reads in the first cycle after reset with overrange codes on
       every lane, reset values of every register (ID and BUILD included),
       every ``pslverr`` case, a write pending over the end of reset, tables
       kept over reset, reset in mid-traffic under random backpressure, and a
       full run afterwards.
     -
   * - ``kgl_top_chain``
     - 16, 14, 128
     - The full chain of blocks 0 and 15 with walk, position and calibration
       tables (one crystal in 16 disabled), an amplitude sweep from 5% to 95%
       of full scale, singles list and prompt pairs against the model, and
       the accounting identity.
     - 8 (apply), R6
   * - ``kgl_top_pairs``
     - 16, 14, 128
     - Back-to-back pairs between random blocks under all pairs, kill all (with
       an energy floor) and highest energy (with one pair of blocks excluded by
       the pair map), prompt and delayed, frame marks every 3000 instants.
     - 4, 5, R2
   * - ``kgl_top_time``
     - 16, 14, 128
     - Skewed lanes, a sync while idle to 3000 instants before the 48-bit wrap,
       equal times from blocks 2 and 9 paired across the wrap, a sync during
       the run and one after the run with singles in flight (both ignored), and
       a sync once idle again.
     - 7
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
       link with the singles-list reconciliation. It prints the measured rates.
     - 1, 11, R1, R6
   * - ``kgl_top_backlog``
     - 16, 14, 128
     - Pairs with the longest delay (1,024 samples) while the link stalls for
       40,000 of every 70,000 cycles, so the coincidence queues fill and stall
       the merge, and the backlog drains when the link returns.
     - 4
   * - ``kgl_top_holdoff32``
     - 32, 16, 512
     - 32 blocks at the longest hold-off (192 instants) with pairs: no single
       is late, counters against the model and the identity.
     - 3
   * - ``kgl_top_sweep_small``
     - 4, 12, 64
     - The chain test at the small corner of the parameters.
     -

The build column gives ``NUM_BLOCKS``, ``SAMPLE_WIDTH`` and ``MERGE_DEPTH``.
Review cases 2, 6, R3 and the snapshot class have no top-level test yet, and
neither do tag errors, stuck channels or a commit during a run.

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
     - ``kgl_top_reset``
   * - lane skew of 0, 1, 2 and 3 cycles
     - ``kgl_top_time``, ``kgl_top_static``
   * - sync accepted, ignored in a run, ignored with singles in flight
     - ``kgl_top_time``
   * - 48-bit wrap inside a coincidence window
     - ``kgl_top_time``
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
   * - singles-list entry dropped at the egress
     - ``kgl_top_target2``
   * - disabled crystal, hit with a negative channel energy
     - ``kgl_top_chain``, ``kgl_top_pairs``
   * - effective hold-off of 192 instants
     - ``kgl_top_holdoff32``
   * - frame marks merged and sent
     - ``kgl_top_pairs``, ``kgl_top_backlog``

Running
-------

``make test`` runs every test on its seeds with a short target-2 run of
2,000 singles. ``make targets`` runs target 2 at full length (10,000 singles
by default, ``TARGET2_SINGLES`` and ``TARGET2_SEEDS`` change it) and prints
the measured figures next to the required ones. A run that fails to meet a
target fails.

A failing run can be repeated with ``+trace_hits``, which prints every hit of
the model as it leaves its lane, and ``+stream_messages=N`` lifts the limit on
printed stream mismatches. ``+generator=KEY=VALUE`` adds a generator option,
for example ``+generator=sigma=0`` to remove the noise.

Results
-------

All nine tests build and run against the RTL. None passes yet:

.. list-table::
   :header-rows: 1

   * - Finding
     - Tests that show it
   * - A hit with a negative channel energy gives a single with energy 65535
       and a position at a corner of the block.
     - ``kgl_top_pairs``, ``kgl_top_reset``, ``kgl_top_chain``
   * - With noise on the lanes, single energies differ from the model by a few
       counts. Without noise they agree, and an independent implementation of
       the baseline rules agrees with the model.
     - all
   * - ``TIME_LO`` reads one less than the time base after an accepted sync.
     - ``kgl_top_time``
   * - With 32 blocks and 16-bit samples every block stays in settle, so every
       arrival is a drain loss.
     - ``kgl_top_holdoff32``
   * - A pulse whose leading edge falls on the end of an earlier, larger
       pulse's deconvolution window (``m`` instants later) gives no arrival, so
       it is counted nowhere. The reference model does the same, because the
       arrival rule in ``doc/interface.rst`` produces it.
     - ``kgl_top_target2``
