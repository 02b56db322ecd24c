# kgl_admit_buffer at 4 blocks and 4 entries keeps every entry with one owner, keeps the reservations and releases each single once in order. Bounded at depth 11.
[options]
mode bmc
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_ram_1r1w.sv kgl_admit_buffer.sv kgl_formal_reset.sv kgl_formal_share.sv kgl_admit_buffer_top.sv --top kgl_admit_buffer_top
prep -top kgl_admit_buffer_top

[files]
rtl/kgl_pkg.sv
rtl/common/kgl_ram_1r1w.sv
rtl/core/kgl_admit_buffer.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_formal_share.sv
dv/formal/kgl_admit_buffer_top.sv
