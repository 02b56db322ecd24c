# kgl_cascade_ring drops a remote single as late only when it lies at or below the F of the stage 0 cycle its decision used, and never hands on a remote single at or below that F. Bounded at depth 20.
[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -G CHECK=1 kgl_pkg.sv kgl_macro_regfile_model.sv fakeregfile_64x64.sv kgl_ram_1r1w.sv kgl_cascade_ring.sv kgl_formal_reset.sv kgl_cascade_ring_top.sv --top kgl_cascade_ring_top
prep -top kgl_cascade_ring_top

[files]
rtl/kgl_pkg.sv
rtl/macros/kgl_macro_regfile_model.sv
rtl/macros/fakeregfile_64x64.sv
rtl/common/kgl_ram_1r1w.sv
rtl/core/kgl_cascade_ring.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_cascade_ring_top.sv
