# Kinglet-DAQ

Kinglet-DAQ is a sampled-waveform PET acquisition and coincidence front end in
SystemVerilog. It takes the 14-bit ADC samples of 16 detector blocks (four
light-sharing SiPM channels each, 112.5 MSPS), extracts energy and
sub-nanosecond time per block with digital pulse processing, and sends a
time-ordered list-mode stream of singles and of prompt and delayed coincidences
on a 64-bit AXI4-Stream port. Everything runs on one 450 MHz clock, and
software reaches the registers over APB4.

Release 1.0 is commit 00003fc. Every feature of that release is built and
tested at the top level. The main branch has since added the cascade port, the
first item of the later work, which changes the layout of prompt and delayed
records (six-bit global blocks, see `doc/interface.rst`). Its state is given
under Features and Known issues.

```
  lane b (x NUM_BLOCKS)
 +---------------------------------------------------------+
 | ingress -> mwd -> shaper -> cft -> hitdet --snapshots--+------------------+
 +-----------------------------------|---------------------+                  |
                                     v hits                                   v
   blockbuild (round robin) -> admit -> merge -> cascade -> coinc -> egress -> AXI4-Stream
                                           |        ^ v other chip       ^
                                           \------ singles list --------/
   ctrl: APB4, shadow and active settings, counters, time base, sync, frames
```

## Features

- One default build of 16 blocks and 14-bit samples. By parameter the chip
  takes 4 to 32 blocks, 12- to 16-bit samples and a shared singles buffer
  (merge depth) of 64 to 512 entries, a power of two.
- Ports: one sample lane per block that carries its four channels with a TDM
  channel tag, a scanner sync that loads the 48-bit sample-count time base,
  32-bit APB4 registers and a 64-bit AXI4-Stream output.
- Per channel: pedestal, gain, overrange and stuck-channel detection,
  moving-window deconvolution (running sum and fixed-point 1/tau multiply)
  with a per-channel decay constant, trapezoid with a protection gap,
  baseline over hit-free windows, bipolar constant-fraction timing with a
  zero-crossing search interpolated to 1/64 sample, walk correction table.
- Per block: single or double moving-window deconvolution, one arrival
  detector on the deconvolved step of the four channels, with a fixed
  outcome per arrival (hit, pile-up or drain loss), energy pick, pile-up
  flag or reject, energy sum and Anger position with a pipelined reciprocal,
  64 x 64 position table, per-crystal gain, time offset and enable for 256
  crystals.
- Token-bucket admission per block, a shared singles buffer with reserved
  entries per block and a shared pool, and a 16-way timestamp merge whose
  watermark drops and counts a single later than 256 samples.
- Prompt and delayed coincidence windows with a delay of up to 1,024
  samples, a block-pair map, an energy window and three multiple-coincidence
  policies (all pairs, kill all, highest energy). Every record carries the
  time difference of its pair.
- Weighted deficit round robin across prompt, delayed, singles-list and
  snapshot classes, in which coincidences are never displaced by the lower
  classes. Inside the singles list the blocks take weighted rounds, and
  inside the snapshot class a deficit round robin, so that every weight from
  0 to 255 gives a backlogged block its share. Snapshots of the
  raw waveform per hit, and frame marks that carry per-block counters.
- Shadow settings applied per block at a frame boundary after that block
  drains, per-block loss, pile-up and dead-time counters, and a counter for
  every lost event.
- One asynchronous reset with a synchronized release. No port accepts a
  transfer while the chip is in reset, and an access in the first cycle
  after reset completes normally.
- Times compare modulo 2^54, so the time base can wrap inside a coincidence
  window. Equal times of two blocks release the lower block first and both
  can pair. Pile-up inside the CFT delay, a block reconfigured with singles
  in flight and long link backpressure while the delayed window fills are
  handled with every lost single counted and no record dropped or sent
  twice.
- Between two accepted syncs the merged stream never goes back in time.
  Every admitted single is delivered or counted and never duplicated, and
  every qualifying pair is reported exactly once under the chosen policy.
- A cascade port (64-bit AXI4-Stream out and in) that joins two chips into
  one ring of 2 x `NUM_BLOCKS` blocks. Each chip sends every released single
  with a sequence number and a CRC-16, merges the other chip's singles with
  its own in ring order behind a hold FIFO and a time-out of `CASC_SLACK`
  samples, finds the pairs of the whole ring and reports those whose first
  single is its own. Lost, late and damaged packets are counted exactly, and
  under kill all and highest energy a candidate whose span meets a gap in the
  chip's view of the other chip is withheld and counted in `CASC_PAIR_LOST`.
  A settings digest and a time check in every progress packet set
  `CASC_STATUS.SPLIT` when the two chips disagree.
- The four targets of the requirements: CFT time error within 1/32 sample
  RMS and energy within 0.5%, 8 M singles/s with pile-up rejection the only
  loss, snapshot shares within 5% of the weights, and a block flooded at
  20 M triggers/s that leaves the others bit-identical (see Measured
  results).

The ports, registers, formats and rules are specified in `doc/interface.rst`,
the microarchitecture in `doc/design.rst`, the design review in
`doc/design_review.rst`, the tests in `doc/test_plan.rst` and the synthesis
results in `doc/timing.rst`. The cascade port is specified in
`doc/interface.rst` and designed in `doc/design_cascade.rst`, and
`doc/cascade.rst` gives the model checking of its exchange. The C register
header is
`sw/include/kgl_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL by unit and the file lists (`kgl_rtl.f` for synthesis, `kgl_sim.f` adds the RAM macro models) |
| `dv/` | checkers, unit, lane and top-level testbenches, C reference model and waveform generator, NumPy model, planted faults, test inputs in `dv/tests/cases/` |
| `doc/` | specification and design documents (reStructuredText) |
| `syn/` | elaboration, synthesis and timing scripts |
| `sw/include/` | register header |

## Running

The test command is `make lint test elab formal coverage mutants`, which
`.ci/run` calls after installing what it needs. The tools are Verilator 5.052
with `verilator_coverage`, slang, Yosys with `read_slang`, SymbiYosys with
Bitwuzla, `verible-verilog-format`, a C compiler and Python 3 with NumPy and
SciPy. The Yosys elaboration reads the ASAP7 macro Liberty files from `$FLOW_HOME`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit and on `kgl_top` in the default build and four corners of the parameter sweep, and `verible-verilog-format --verify` on every file of `rtl/` |
| `make test` | the wrapper, merge, coincidence, egress singles scheduler, cascade and control unit tests on seeds 1 to 3, the lane tests on seed 1 (`kgl_lane_random` on seeds 1 to 8), the top-level tests on seeds 1 and 2 (the snapshot and isolation tests on seed 1, `kgl_top_coinc_trickle` and `kgl_top_coinc_trickle_wide` on seeds 1 to 4, `kgl_top_coinc_trickle32` on seeds 3 and 4), the two-chip cascade tests of `dv/ring/` on seeds 1 and 2, the C model and generator self-tests, and the target 1 measurement |
| `make elab` | Yosys elaboration of every unit and of `kgl_top` with latch, loop and driver checks, and a sat proof at the smallest build that no reset can raise, move or change a write into a walk, position or calibration table |
| `make target1` | target 1 on the lane against the NumPy/SciPy model |
| `make targets` | target 2 at full length (10,000 singles, two seeds, 10 Gb/s and throttled link) |
| `make target3` | target 3 at full length (1,000 snapshots per block, two weight sets) |
| `make target4` | target 4 at full length (200,000 instants of flood) |
| `make formal` | the SymbiYosys proofs in `dv/formal/` (k-induction or bounded, each file states which) |
| `make coverage` | line, branch and cover point coverage of the run of each test's first seed, seed 1 for all but `kgl_top_coinc_trickle32`, for every test not in `KNOWN_FAILS` (the runs of `make test` when both run in one call), against the 90% floor and the test plan's cover points |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv`, each on a copy of the tree, and the equivalence proofs of the rows that name one |
| `make synth` | synthesis of the full chip and slow-corner timing |
| `make synth-unit KGL_UNIT=<unit>` | synthesis and slow-corner timing of one unit (`SYN_UNIT_BLOCKS`, `SYN_SAMPLE_WIDTH` and `SYN_MERGE_DEPTH` set its build) |
| `make pnr` | layout of each unit of `PNR_UNITS` with the stock flow at 4 blocks, 12-bit samples and merge depth 64, then sign-off timing at the slow and fast corners |
| `make pnr-reset` | the routed netlist of every unit of `PNR_UNITS` started from X in Icarus, which must leave reset with every control output known |
| `make gate-test` | synthesis of `kgl_top` at 4 blocks, 12-bit samples and merge depth 64, and the chain test of that build on the netlist in Verilator |
| `make gate-reset` | that `kgl_top` netlist started from X in Icarus, which must leave reset with every control output known |
| `make model` | the Murphi models of the cascade exchange in `dv/protocol/` with Debian's `rumur`, outside CI |

Failing tests stay in the suite. They are named in `KNOWN_FAILS` in the
Makefile and in the list below, run with the others, and are reported apart
from the pass and fail count.

Verilator 5.052 zero-extends `int'($signed(e))` of an element `e` of a signed
packed array inside a struct once `$bits` of that struct is taken anywhere in
the design. `dv/tests/cases/verilator_signed_element.sv` shows it in 21 lines
(Icarus prints the correct -12). The RTL therefore writes every sign extension
as explicit replication of the sign bit, with operands at the result width.

## Measured results

Each row names the commit it was measured on. Where that commit was not
recorded, the row names the commit that recorded the figure.

| Figure | Requirement | Measured | Measured by |
| --- | --- | --- | --- |
| CFT time error, RMS, 113 pulses from 5% to 95% of full scale | at most 1/32 sample | 0.0088 sample, recorded with commit 6d6fc7b | `make target1` |
| largest energy error against the double-precision model | within 0.5% | 0.036%, same run | `make target1` |
| hits not bit-exact to the C model in that run | 0 | 0, same run | `make target1` |
| the same through the whole chip, 115 pulses on block 0, seeds 1 and 2: RMS time error, largest energy error, hits not bit-exact | 1/32 sample, 0.5%, 0 | 0.0099 and 0.0088 sample, 0.063% and 0.051%, 0, recorded with commit f41910c | `kgl_top_accuracy` in `make test` |
| target 2, accepted singles at 8 M/s Poisson (7.93 and 8.17 M/s measured), 10 Gb/s link, seeds 1 and 2 | at least 10,000, pile-up the only loss | 10,541 and 10,486, no other loss, on commit 7ecc618 | `make targets` |
| target 2, pulses not accounted for per block, 10 Gb/s and throttled link | 0 | 0, same runs | `make targets` |
| target 2, throttled link, delivered singles plus `SINGLES_LIST_DROP` against `ACCEPTED` | equal | 3,633 + 931 = 4,564 and 3,687 + 828 = 4,515, same runs | `make targets` |
| target 3, largest deviation of a block's snapshot share from its weight's share, at least 1,000 snapshots per block | within 5% | 0.06% (one block at weight 3, fifteen at 2), 0.26% (weights 1 to 8), on commit 7ecc618 | `make target3` |
| singles-list share of each backlogged block against its weight's share, weights 1 to 8, and 17, 255, 0 and 1, seeds 1 and 2 | within 5% | 1.0000 of the weight share for every block in both sets (whole cycles of rounds), every pair within the bound of the rule, on commit 2c09856 | `kgl_top_list_shares` in `make test` |
| snapshot share of each backlogged block in beats, weights 0, 255, 1 and 17, seeds 1 and 2 | within 5% | 0.9998 to 1.0000 of the weight share over 30 rounds, on commit 2c09856 | `kgl_top_snapshot_weights` in `make test` |
| target 4, other blocks' singles and coincidences that differ from the run without the flood (20.15 M triggers/s, 200,000 instants) | 0 | 0 of 12,038 singles, 3,508 prompt and 1,362 delayed records, on commit 7ecc618 | `make target4` |
| pulse-pair spacing at which every pair gives two arrivals, generator pulse shape | the specification's R is 8 instants | 6 instants (ratios 1:1 and 4:1), 5 (1:4), recorded with commit 982c592 | `tb_kgl_lane` case `pair_spacing` |
| proofs of order, ownership, release once, coincidence policies, coincidence priority and the singles-list service bound (FIFO, skid, arbiter, admission, merge, prompt and delayed windows, egress) | proofs at small sizes, depth stated | 18 of 18 pass, 7 by k-induction and 11 bounded at depths 11 to 21 (see `doc/test_plan.rst`), on commit f6de989 | `make formal` |
| RTL lines and branches reached by the tests, after 12 listed exclusions | 90% | 99.8% of lines (3,903 of 3,911), 99.3% of branches (1,303 of 1,312), on commit f6de989 | `make coverage` |
| test plan cover points hit | every one | 74 of 76, same run. The two missed points are listed in `COVERAGE_KNOWN_MISS` and under Known issues | `make coverage` |
| loss counters made to count by a top-level test against the model | every one | every per-block and coincidence loss counter except `LATE_DROP`, which no legal setting can make count (`kgl_top_late` checks it stays 0 and `kgl_admit_chk` asserts it), on commit 9618cb2 | `make test` |
| planted faults | 30 drawn, all caught or proved equal, at most two waived | 41 rows: 37 caught, 4 proved equivalent, 0 survive, 0 not run, none waived, on commit f6de989 | `make mutants` |
| `.ci/run` on a fresh clone with an empty `HOME`, 8 cores | aim of 30 minutes | passed in 99.7 minutes on commit f6de989, beside the netlist checks, three unit syntheses and the end of a layout: lint 104 clean, test 169 passed, 0 failed and 7 known failures (the tests of `KNOWN_FAILS`, see Known issues), elab 42 clean, formal 18 of 18, coverage 99.8% of lines and 99.3% of branches with 74 of 76 cover points, mutants 37 killed and 4 proved equivalent. The aim of 30 minutes is missed. The last run on a quiet machine, of a tree whose RTL and tests equal those of 48bc86e, took 50.0 minutes | `.ci/run` |
| worst setup slack at the slow corner of each unit at 16 and 32 blocks, and of the lane | not negative | On the current RTL: `kgl_merge` +421.5 ps at 16 blocks and +463.7 ps at 32 (commit 074fb0d), `kgl_coinc` +351.2 ps at 16 blocks (commit fcf9fe0), `kgl_cascade` +134.5 ps at 16 blocks and +53.4 ps at 32 (commit d3b365b), `kgl_ctrl` +877.4 ps at 16 blocks (184,803 cells) and +860.8 ps at 32 (362,049 cells) on commit f6de989, `kgl_blockbuild` +157.5 ps at 16 blocks (56,220 cells) on commit f6de989, the lane +481.1 ps at 16 bits (49,869 cells) on commit 0a58551, and the lane +481.1 ps at 12 bits (45,137 cells) and at 14 bits (47,294 cells) on commit 48bc86e. The current `kgl_admit` (changed in 1c21c29) and `kgl_egress` (changed in fcf9fe0) have not been synthesized at 16 or 32 blocks, nor the current `kgl_coinc` at 32 blocks or `kgl_blockbuild` at 32 blocks. `doc/timing.rst` lists the runs of earlier RTL | `make synth-unit` |
| worst setup slack at the slow corner, full chip | not negative | +396.8 ps, no failing endpoint, 1,179,360 cells, on commit 7ecc618, whose RTL is that of release 1.0. The full chip with the cascade port has not been synthesized | `make synth` |
| routed units at 4 blocks, 12-bit samples, merge depth 64: nets routed, router DRC, worst setup and hold slack at the slow (WC) and fast (BC) corner | all routed, 0, none negative | `kgl_merge` (commit e753b7b, 12,836 cells): all, 0, WC +407.7 / +36.5 ps, BC +895.4 / +23.2 ps. `kgl_admit` (commit f098847, 18,923 cells): all, 0, WC +184.8 / +45.7 ps, BC +769.0 / +20.4 ps. `kgl_egress` (commit 7ecc618, 26,878 cells): all, 0, WC +397.7 / +30.1 ps, BC +836.2 / +16.7 ps. `kgl_blockbuild` (commit 2669f1d, 31,542 cells): all, 0, WC +203.6 / +42.0 ps, BC +329.6 / +0.1 ps. `kgl_lane` (RTL of commit efdde35, 47,351 cells): all, 0, WC +252.8 / +24.1 ps, BC +786.3 / +18.3 ps. `kgl_ctrl` (commit f6de989, 64,264 cells): all, 0, WC +545.6 / +30.5 ps, BC +883.5 / +20.7 ps. `kgl_coinc` (commit 05737af, 50,771 cells): all, 0, WC +187.9 / +24.7 ps, BC +744.3 / +21.4 ps. Every run used the shipped `syn/config.mk`. The `kgl_merge`, `kgl_admit`, `kgl_lane` and `kgl_ctrl` rows are of the current RTL. The `kgl_blockbuild` row is of the RTL before the table access states became one flop each (d074b3d), and the current block builder has no layout (see Known issues). The `kgl_egress` and `kgl_coinc` rows are of the release's RTL, and `kgl_cascade` has no layout | `make pnr` |
| routed units of the row above started from X in Icarus | every control output known after reset | known in every cycle of reset and the 32 after it, for each of the seven layouts of that row, on the commit of each | `make pnr-reset` |
| synthesized netlists of the seven units at 4 blocks, 12-bit samples, merge depth 64, started from X in Icarus | every control output known after reset | 7 of 7 pass, on commit 6ec8af6 | `make pnr-reset PNR_DIR=$PWD/build/syn PNR_RESET_STEM=1_2_yosys` |
| synthesized `kgl_top` at 4 blocks, 12-bit samples, merge depth 64, started from X in Icarus | every control output known after reset | every output but the payload `m_casc_tdata` known in every cycle of reset and the 32 after it, on commit f6de989 | `make gate-reset` |
| synthesized `kgl_top` at 4 blocks, 12-bit samples, merge depth 64, chain test of that size (`kgl_top_sweep_small`) on seed 1 in Verilator | passes one top-level test | passes in full, same stream as the RTL run (59 singles, 22 prompt, 7 frame marks, 254 beats), 921 s wall time beside a CI run and a unit synthesis, on commit f6de989 (446,043 cells, 42 macros) | `make gate-test` |

## Known issues

Each line is a missed target, a failing test, a weakness or a feature not
built yet.

- The planted faults M05, M06, M26 and M31 are proved equivalent by
  k-induction on SymbiYosys miters of a gold and a gate copy
  (`dv/formal/equiv/`), not by eqy or mcy as the requirements name. eqy
  proves partitions between matched registers and starts unmatched ones from
  independent states, so it cannot carry the facts these rows rest on (a
  completion never comes before the first check cycle after a reset, a hit's
  pick always ends before its launch). The M06 proof assumes two input rules
  of the shaper, which `kgl_hitdet_input_chk` asserts in every simulation.
  M05's line is the reset value of `run_static_write_q`, not of `error_q`.
- Several proofs are bounded or cut down: the singles buffer is proved at 4
  entries (below the legal 64) and the whole admission at depth 18, token
  buckets never refill in them, the coincidence proofs run four singles at
  four blocks with the pair map and energy window open and no window
  overflow, the delayed window is proved under all pairs only, with three
  singles at two blocks and without the delay line in front of it,
  `kgl_egress` is proved in four parts rather than whole, and the two
  cascade proofs run `kgl_cascade_ring` with a receive FIFO of two singles
  and window and delay at 0, without a sync or a change of ENABLE after
  reset and without the contents of the gap table.
- The flooded block of target 4 packs pulses 4 instants apart, closer than
  the specification's pulse-pair resolution of 8 instants (6 measured with
  the generator's pulse). Its counters equal the model's, but its accounting
  identity against injected pulses cannot hold and is not checked.
- `kgl_ctrl` takes about 11,000 cells per block (184,915 at 16 blocks), nearly
  all of it per-block settings, counters and frame-mark captures in flops.
  They were not moved into register files, because the apply copies every
  setting of a block and a frame boundary captures every counter in one
  cycle, which a RAM port cannot do without a change of the specification.
- Synthesis, `make synth` and `make synth-unit`, is timed at the slow corner
  only, and hold and the fast corner are timed only in the unit layouts. The
  hierarchy is kept, but slang gives every instance a module of its own, so
  the 16 lanes are synthesized one by one rather than once.
- The whole chip is far past the 40,000 cells that one layout run takes, so
  `make pnr` lays out the units of `PNR_UNITS` one by one, from one
  configuration and one SDC, at 4 blocks, 12-bit samples and merge depth 64.
  `PNR_UNITS` holds seven of the eight units, all but `kgl_cascade`.
  `kgl_lane`, `kgl_ctrl` and `kgl_coinc` are past 40,000 cells even there,
  and their detailed routing took 16.2 to 20.0 GB, so two of them cannot run
  side by side in this machine's memory, and `kgl_ctrl` (20.0 GB) can run
  only with no other build beside it. No routed netlist of `kgl_top`
  exists.
- `make gate-test` runs one top-level test (the chain test at 4 blocks, one
  seed) on the synthesized `kgl_top` only. The netlist is flattened into
  gates from the cells' Liberty functions, with no timing, and the checkers
  that bind into the units, the block builder's model comparison among
  them, are left out. So are the checks of `kgl_top_chk` that read internal
  nets, its drain and admission clear checks (see `doc/timing.rst`).
- Eight coverage exclusions stand for branches that end in `return`, which
  Verilator 5.052 never counts (`dv/tests/cases/verilator_return_coverage.sv`).
- `kgl_top_reconfig` commits while block 5's singles wait in the buffer,
  at an instant drawn from the seed. When the coincidence unit starts to
  hold the merge depends on the traffic, and on seed 4 (not in the suite) it
  comes only after the apply, so the singles are held by the merge horizon
  alone. No port shows the hold, so the test does not check it.
- The cascade port is built, with its unit tests, proofs, planted faults and
  ten two-chip tests, but its work is not finished. Not done: `make
  synth-unit` of the current `kgl_coinc` at 32 blocks (its 64-block ring),
  `make synth` of the full chip with the port, and the layouts of the units
  that the port added or changed. `kgl_cascade` has no layout and is not in
  `PNR_UNITS`. The layouts of `kgl_coinc` (commit 05737af) and `kgl_egress`
  (commit 7ecc618) are of the release RTL, and the port changed both units in
  fcf9fe0. The nine cases of the cascade model checking run as directed cases
  of the unit tests `kgl_cascade_ring` and `kgl_cascade_link`, not as
  top-level tests of their own. No test floods a block on a chip of the ring
  while the peer stalls at the largest slack (review row C4). The C model does
  not predict gaps, so the two-chip tests check withheld pairs against a bound
  (missing records at most `CASC_PAIR_LOST` plus twice the late and lost
  singles) rather than exactly. In `kgl_top_cascade_late_multiple` the chip at
  position 1 owns no kill-all record, and no top-level run sends a remote
  single late while it waits in the receive FIFO (case 6).
- `kgl_top_overload` and `kgl_top_overload_unsynced` fail on both seeds since
  the cascade port was added, and are in `KNOWN_FAILS`. They stall the merge
  through the coincidence unit, and both the singles that the blocks accept
  and the stream differ from the model. The suspected cause, not shown, is the
  hold FIFO of `kgl_cascade`, which the local singles pass with ENABLE clear
  too and which takes up to 65 singles before the stall reaches the merge. Not
  fixed.
- `kgl_top_coinc_trickle_wide` runs the dense-pairs case of
  `kgl_top_coinc_trickle` at the reset window of 32/64 sample and is in
  `KNOWN_FAILS`. On most seeds the stalled merge refuses singles for buffer
  space, which the model does not predict, so the run fails its exact
  comparison with the model although accepted plus refused singles match.
  The records themselves are checked by `a_pairs_complete` in every run.
  `kgl_top_coinc_trickle` runs the same case at 20/64 sample, where no single
  is refused.
- `syn/table_writes.tcl` (in `make elab`) proves that an asserting reset,
  reaching the flops at any times and in any order, lets a table write
  complete as addressed or drops it and never raises, moves or changes one,
  on all 12 table write ports at 4 blocks. Its limits: it follows the reset
  over two clock edges, not to the end of an access (past them, only the
  design rule that the APB slave takes an access in its setup cycle or in
  the first cycle after reset, and the block builder a start only when
  idle, keeps an access from being taken twice); it starts from the
  states that meet an invariant of the two access state machines, which it
  proves kept by every step but does not prove reached from reset by any
  other means than the reset values; and it gives the valid flops of the
  block builder's hit pipeline the same reset arrival in both runs, so a
  reset that reaches only those flops is not covered. Clearing one of them
  can release a position or calibration write that waits for a lookup a
  cycle or more early, at its own address and data, which the rule allows.
  No simulation test asserts a reset during a table access.
- The block builder has no layout of its current RTL, so its table write
  mend has no `make pnr-reset` of a routed netlist and no sign-off timing
  at the slow and fast corners. Since its layout of 2669f1d it has changed
  three times: a position write without its own word is dropped (033afb5),
  the access states are one flop each with a one-cycle start (d074b3d), and
  a start is taken only when idle (f6de989). Layouts of 033afb5 and d074b3d
  were started and stopped in detailed routing to leave memory to other
  runs, and none of f6de989 was run, because the machine's memory holds
  only one detailed routing of `kgl_ctrl` or `kgl_blockbuild` at a time and
  the `kgl_ctrl` layout and the CI run came first. The `kgl_blockbuild`
  layout row above is of 2669f1d.
- The cover point `kgl_top_cov.c_merge_held_long_stall` (the merge held
  through a long link stall) is listed in `COVERAGE_KNOWN_MISS`, because the
  coverage run of `kgl_top_backlog`, the test meant to reach it, does not.
- The cover point `kgl_cascade_cov.c_receive_full` (the receive FIFO full)
  is listed in `COVERAGE_KNOWN_MISS`, because no test is known to fill the
  receive FIFO. No two-chip test holds a ring merge long enough while the
  peer keeps sending.
- `.ci/run` takes 50 minutes on this machine's 8 cores when nothing else
  runs, and 99.7 minutes beside other builds (commit f6de989), against the
  requirements' aim of 30. Most of it is `make test` and `make mutants`,
  which builds the top level again for each planted fault.
- A restart whose START progress packets are all lost on the link is counted
  as a run of up to 65,535 lost singles, as the interface specification
  states.
- No test makes `LATE_DROP` count, because no legal setting makes a single
  late. `kgl_top_late` and `kgl_top_holdoff32` check that it stays 0 on the
  longest paths, and `kgl_admit_chk` asserts that it never counts.
