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

The test command is `make lint test elab`, which `.ci/run` calls after
installing what it needs. The tools are Verilator 5.052, slang, Yosys with
`read_slang`, a C compiler and Python 3 with NumPy and SciPy.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build and the parameter corners |
| `make test` | unit, lane and top-level tests with assertions on |
| `make elab` | Yosys elaboration of the whole design with latch, loop and driver checks |

## Measured results

None yet.

## Known issues

- Not built yet: see the list below, which is kept up to date as units land.
