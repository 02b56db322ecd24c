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
- Per block: one arrival detector with a fixed outcome per arrival (hit,
  pile-up or drain loss), pile-up flag or reject, Anger position with a
  pipelined reciprocal, 64 x 64 position table, per-crystal gain and time
  offset.
- Token-bucket admission, a shared singles buffer with reserved entries per
  block, a 16-way timestamp merge and prompt and delayed coincidence windows
  with three multiple-coincidence policies.
- Deficit round robin across coincidence, singles-list and snapshot classes,
  frame marks with per-block counters, and a counter for every lost event.

The ports, registers, formats and rules are specified in `doc/interface.rst`,
the microarchitecture in `doc/design.rst`, and the design review in
`doc/design_review.rst`. The C register header is `sw/include/kgl_regs.h`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL by unit and the file lists (`kgl_rtl.f` for synthesis, `kgl_sim.f` adds the RAM macro models) |
| `dv/` | checkers, unit and top-level testbenches, C reference model and waveform generator, NumPy model, test inputs in `dv/tests/cases/` |
| `doc/` | specification and design documents (reStructuredText) |
| `syn/` | elaboration and synthesis scripts |
| `sw/include/` | register header |

## Running

The test command is `make lint test elab mutants`, which `.ci/run` calls after
installing what it needs. The tools are Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys, a C compiler and Python 3 with NumPy and SciPy. The
Yosys elaboration reads the ASAP7 macro Liberty files from `$FLOW_HOME`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every unit and on `kgl_top` in the default build and four corners of the parameter sweep |
| `make test` | wrapper, merge and coincidence unit tests, the lane tests, the top-level tests, the C model and generator self-tests, and the target 1 measurement |
| `make elab` | Yosys elaboration of every unit and of `kgl_top` with latch, loop and driver checks |
| `make target1` | target 1 on the lane against the NumPy/SciPy model |
| `make targets` | target 2 at full length (10,000 singles) |
| `make formal` | bounded proofs in `dv/formal/` |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` whose test passes, each on a copy of the tree |
| `make synth-unit KGL_UNIT=<unit>` | synthesis and slow-corner timing of one unit at 4 blocks |

Failing tests stay in the suite. They are named in `KNOWN_FAILS` in the
Makefile and in the list below, run with the others, and are reported apart
from the pass and fail count.

## Measured results

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| CFT time error, RMS, 113 pulses from 5% to 95% of full scale | at most 1/32 sample | 0.0088 sample | `make target1` |
| largest energy error against the double-precision model | within 0.5% | 0.036% | `make target1` |
| hits not bit-exact to the C model in that run | 0 | 0 | `make target1` |
| merge order and single release at 4 blocks | proof | passes, bounded at depth 14 | `make formal` |
| planted faults of the units with passing tests | 30 drawn, all caught or proved equal | 14 run: 12 caught, 2 survive | `make mutants` |
| worst setup slack at the slow corner, 450 MHz, per unit at 4 blocks | not negative | see `doc/timing.rst` | `make synth-unit` |

## Known issues

Each line is a missed target, a failing test or a feature not built yet.

- Target 2 is not met. The arrival detector misses a pulse whose leading edge
  comes about ``m`` instants after a larger pulse on the same block, because
  the end of the first pulse's MWD response cancels the edge. About 0.5% of
  pulses at 500 k/s per block are counted nowhere, so the exact accounting
  identity fails (`tb_kgl_top_target2`, 8 of 2,362 pulses in the short run).
  Design review row R7 gives the proposed fix.
- The top-level tests `tb_kgl_top_reset`, `tb_kgl_top_chain`,
  `tb_kgl_top_pairs`, `tb_kgl_top_time`, `tb_kgl_top_static`,
  `tb_kgl_top_target2`, `tb_kgl_top_backlog`, `tb_kgl_top_holdoff32` and
  `tb_kgl_top_sweep_small` fail. The register, reset and `pslverr` checks of
  `tb_kgl_top_reset` pass. The stream differs from the model in a few singles
  per run, for the reasons in the next three lines.
- After a commit on a disabled or unlocked block, the chip applies one time
  base step later than the model, because the controller offers the commit
  in the cycle after the step and the lane then counts 32 steps, while the
  model counts the step itself. Every baseline window then ends one instant
  later, and energies differ by a few counts under noise. The rule in
  `doc/interface.rst` has to be made exact and one side changed.
- Verilator 5.052 drops the sign extension of a signed operand in some
  multiplies and casts in the larger top-level builds, although the same RTL
  simulates correctly in the lane testbench. Seen so far: the gain multiply
  in `kgl_ingress` at 16-bit samples (blocks never leave settle in
  `tb_kgl_top_holdoff32`), energies saturating later in the same build, and
  a hit with a small negative channel energy counted as `INVALID_ENERGY`.
  The hit energy sign fill in `kgl_hitdet` was rewritten with explicit sign
  bits for the same reason. The other places need the same treatment.
- Fine times off by 1 to 6 steps of 1/64 sample in some singles at the top
  level are not explained yet.
- `tb_kgl_lane_random` seed 1 fails on its state-trace comparison: an idle
  interval lasts 10 cycles in the lane and 12 in the model, while hits and
  counters match. The comparison's tolerance is a testbench heuristic.
- Two planted faults survive the lane test: M06 (reset value of the energy
  pick arm flag in `kgl_shaper`) and M10 (the enable of the stuck and
  overrange flag registers in `kgl_hitdet`). The lane test needs a case that
  checks those flags on hits right after reset and on stuck channels, or M06
  must be proved equal. They are named in `MUTANT_KNOWN`.
- `kgl_lane` misses 450 MHz at the slow corner by 3 ps at 4 blocks, on the
  effective hold-off path in `kgl_hitdet` (`make synth-unit KGL_UNIT=kgl_lane`,
  two attempts: -75.7 ps, then -3.0 ps).
- `make synth` of the full chip and `make pnr` have not completed.
- Targets 3 (snapshot shares) and 4 (isolation) have no test yet. Snapshot
  capture is built and was checked against the model only in a scratch
  testbench, and the lane testbench keeps snapshots off.
- The coverage target, the formal properties of the other units and the
  mutant runs of the block builder, admission, egress and control shares are
  not in CI yet, because those units have no passing test of their own.
