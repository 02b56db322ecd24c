# kgl_cascade_ring at ring position 0 or 1 hands on its ring stream in rising (time, global block) order and never at or below a ring progress already handed over. Bounded at depth 11.
[options]
mode bmc
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -G CHECK=0 kgl_pkg.sv kgl_macro_regfile_model.sv fakeregfile_64x64.sv kgl_ram_1r1w.sv kgl_cascade_ring.sv kgl_formal_reset.sv kgl_cascade_ring_top.sv --top kgl_cascade_ring_top
prep -top kgl_cascade_ring_top

[files]
rtl/kgl_pkg.sv
rtl/macros/kgl_macro_regfile_model.sv
rtl/macros/fakeregfile_64x64.sv
rtl/common/kgl_ram_1r1w.sv
rtl/core/kgl_cascade_ring.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_cascade_ring_top.sv
