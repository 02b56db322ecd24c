# kgl_admit at 4 blocks and 64 entries offers singles in order and gives each one event, accepted exactly when the buffer takes it. Bounded at depth 18.
[options]
mode bmc
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_ram_1r1w.sv kgl_macro_regfile_model.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv kgl_admit_buffer.sv kgl_admit.sv kgl_formal_reset.sv kgl_formal_share.sv kgl_admit_events_top.sv --top kgl_admit_events_top
prep -top kgl_admit_events_top

[files]
rtl/kgl_pkg.sv
rtl/common/kgl_ram_1r1w.sv
rtl/macros/kgl_macro_regfile_model.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/core/kgl_admit_buffer.sv
rtl/core/kgl_admit.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_formal_share.sv
dv/formal/kgl_admit_events_top.sv
