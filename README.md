# Kinglet-DAQ

Kinglet-DAQ is a sampled-waveform PET acquisition and coincidence front end in
SystemVerilog. It takes the 14-bit ADC samples of 16 detector blocks (four
light-sharing SiPM channels each, 112.5 MSPS), extracts energy and
sub-nanosecond time per block with digital pulse processing, and sends a
time-ordered list-mode stream of singles and of prompt and delayed coincidences
on a 64-bit AXI4-Stream port. Everything runs on one 450 MHz clock, and
software reaches the registers over APB4.

```
  lane b (x NUM_BLOCKS)
 +---------------------------------------------------------+
 | ingress -> mwd -> shaper -> cft -> hitdet --snapshots--+------------------+
 +-----------------------------------|---------------------+                  |
                                     v hits                                   v
   blockbuild (round robin) -> admit -> merge -> coinc -> egress -> AXI4-Stream
                                           \------ singles list ---^
   ctrl: APB4, shadow and active settings, counters, time base, sync, frames
```

## Features

- 16 blocks by default, 4 to 32 by parameter; 12- to 16-bit samples.
- Per channel: pedestal, gain, overrange and stuck-channel detection, single or
  double moving-window deconvolution with a per-channel decay constant,
  trapezoid with a protection gap, baseline over hit-free windows, bipolar
  constant-fraction timing interpolated to 1/64 sample, walk correction.
- Per block: one arrival detector on the deconvolved step of the four
  channels, with a fixed outcome per arrival (hit, pile-up or drain loss),
  pile-up flag or reject, Anger position with a pipelined reciprocal, 64 x 64
  position table, per-crystal gain and time offset.
- Token-bucket admission, a shared singles buffer with reserved entries per
  block, a 16-way timestamp merge and prompt and delayed coincidence windows
  with three multiple-coincidence policies.
- Deficit round robin across coincidence, singles-list and snapshot classes,
  snapshots of the raw waveform per hit, frame marks with per-block counters,
  and a counter for every lost event.

The ports, registers, formats and rules are specified in `doc/interface.rst`,
the microarchitecture in `doc/design.rst`, the design review in
`doc/design_review.rst`, the tests in `doc/test_plan.rst` and the synthesis
results in `doc/timing.rst`. The C register header is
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

The test command is `make lint test elab mutants`, which `.ci/run` calls after
installing what it needs. The tools are Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys, a C compiler and Python 3 with NumPy and SciPy. The
Yosys elaboration reads the ASAP7 macro Liberty files from `$FLOW_HOME`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit and on `kgl_top` in the default build and four corners of the parameter sweep |
| `make test` | wrapper, merge and coincidence unit tests, the lane tests, the top-level tests on two seeds, the C model and generator self-tests, and the target 1 measurement |
| `make elab` | Yosys elaboration of every unit and of `kgl_top` with latch, loop and driver checks |
| `make target1` | target 1 on the lane against the NumPy/SciPy model |
| `make targets` | target 2 at full length (10,000 singles, two seeds, 10 Gb/s and throttled link) |
| `make target3` | target 3 at full length (1,000 snapshots per block, two weight sets) |
| `make target4` | target 4 at full length (200,000 instants of flood) |
| `make formal` | bounded proofs in `dv/formal/` |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` whose test passes, each on a copy of the tree |
| `make synth` | synthesis of the full chip and slow-corner timing |
| `make synth-unit KGL_UNIT=<unit>` | synthesis and slow-corner timing of one unit (`SYN_UNIT_BLOCKS`, `SYN_SAMPLE_WIDTH` and `SYN_MERGE_DEPTH` set its build) |

Failing tests stay in the suite. They are named in `KNOWN_FAILS` in the
Makefile and in the list below, run with the others, and are reported apart
from the pass and fail count.

Verilator 5.052 zero-extends `int'($signed(e))` of an element `e` of a signed
packed array inside a struct once `$bits` of that struct is taken anywhere in
the design. `dv/tests/cases/verilator_signed_element.sv` shows it in 20 lines
(Icarus prints the correct -12). The RTL therefore writes every sign extension
as explicit replication of the sign bit, with operands at the result width.

## Measured results

The target 2, 3 and 4 figures come from the simulation commands that their
make targets run, on builds that predate the last lane change (the dead time
of steps after a lock lost before a drain), which none of those runs
exercises. The CI run of the current tree passes their short versions. The
other figures were measured on RTL equal to the current one unless the row
names an earlier commit.

| Figure | Requirement | Measured | Measured by |
| --- | --- | --- | --- |
| CFT time error, RMS, 113 pulses from 5% to 95% of full scale | at most 1/32 sample | 0.0088 sample | `make target1` |
| largest energy error against the double-precision model | within 0.5% | 0.036% | `make target1` |
| hits not bit-exact to the C model in that run | 0 | 0 | `make target1` |
| target 2, accepted singles at 8 M/s Poisson (7.93 and 8.17 M/s measured), 10 Gb/s link, seeds 1 and 2 | at least 10,000, pile-up the only loss | 10,541 and 10,486, no other loss | `make targets` |
| target 2, pulses not accounted for per block, 10 Gb/s and throttled link | 0 | 0 | `make targets` |
| target 2, throttled link, delivered singles plus `SINGLES_LIST_DROP` against `ACCEPTED` | equal | 3,620 + 944 = 4,564 and 3,671 + 844 = 4,515 | `make targets` |
| target 3, largest deviation of a block's snapshot share from its weight's share, at least 1,000 snapshots per block | within 5% | 0.05% (one block at weight 3, fifteen at 2), 0.31% (weights 1 to 8) | `make target3` |
| target 4, other blocks' singles and coincidences that differ from the run without the flood (20.15 M triggers/s, 200,000 instants) | 0 | 0 of 12,038 singles, 3,508 prompt and 1,362 delayed records | `make target4` |
| pulse-pair spacing at which every pair gives two arrivals, generator pulse shape | the specification's R is 8 instants | 6 instants (ratios 1:1 and 4:1), 5 (1:4) | `tb_kgl_lane` case `pair_spacing` |
| merge order and single release at 4 blocks | proof | passes, bounded at depth 14 | `make formal` |
| planted faults | 30 drawn, all caught or proved equal, at most two waived | 22 caught, 8 survive (listed below), 0 not run | `make mutants` |
| worst setup slack at the slow corner, every unit at 16 blocks, `kgl_merge`, `kgl_coinc`, `kgl_egress` and `kgl_ctrl` at 32, `kgl_admit` at 32 with depth 512, the lane at 12, 14 and 16 bits | not negative | +87.8 ps (`kgl_ctrl` at 32 blocks) to +613.0 ps, see `doc/timing.rst` | `make synth-unit` |
| worst setup slack at the slow corner, full chip | not negative | +445.6 ps, no failing endpoint, 1,134,962 cells, on the earlier commit 2ce43ae | `make synth` |

## Known issues

Each line is a missed target, a failing test, a weakness or a feature not
built yet.

- Planted faults survive. M05 (APB slave) and M26 (block builder tables) are
  argued equivalent by reading the RTL but not proved. M06 (reset value of the
  energy pick arm flag in `kgl_shaper`) is argued equivalent because every
  hit's own pick comes before the hit leaves the lane. A SymbiYosys miter of
  two `kgl_shaper` copies failed in its base case, because their un-reset
  data registers start from different values, and it is not in the tree.
  M09 survives because frame boundary times are not compared (next line).
  M21, M23, M28 and M29 need top-level cases with snapshot drops, overrange
  samples on an enabled block, a stuck channel and a hit whose energy sum is
  at or below 0, each with its counter read against the model. All eight are
  in `MUTANT_KNOWN`, and none is waived yet.
- The Frames section does not say which time base step starts the frame
  count when the run bit is set inside an instant. In two runs of
  `tb_kgl_top_pairs` the chip's boundary time is one sample later than the
  model's, so the bench compares frame numbers only.
- The flooded block of target 4 packs pulses 4 instants apart, closer than
  the specification's pulse-pair resolution of 8 instants (6 measured with
  the generator's pulse). Its counters equal the model's, but its accounting
  identity against injected pulses cannot hold and is not checked.
- The model cannot tell a sync accepted in phase 3 that loads exactly the
  next count from a normal time base step, and would start a pending commit
  there while the chip does not. No test produces that case.
- The rule for a lock lost during a drain by instants (apply in cycle
  `t0(D) + 126`) has been checked at one lane skew only
  (`tb_kgl_lane_commit_error`).
- `kgl_ctrl` takes about 10,000 cells per block (167,239 at 16 blocks), nearly
  all of it per-block settings, counters and frame-mark captures in flops.
  They were not moved into register files, because the apply copies every
  setting of a block and a frame boundary captures every counter in one
  cycle, which a RAM port cannot do without a change of the specification.
- `make synth` of the full chip has completed only on commit 2ce43ae, which
  predates the new arrival detector, the merge pop register and the other
  changes of the units. A run on the current RTL was stopped before it
  finished. Every unit has been synthesized on RTL equal to the current one.
  The hierarchy is kept, but slang gives every instance a module
  of its own, so the 16 lanes are synthesized one by one rather than once.
- `make pnr` has not been run on any unit, and no timing has been taken at
  the fast corner or after clock tree synthesis.
- The coverage target and formal properties of the units other than the
  merge are not in CI yet.
- The stream checker keeps its mismatch messages in a 4 kB buffer, so a long
  failing run reports only its first mismatches.
