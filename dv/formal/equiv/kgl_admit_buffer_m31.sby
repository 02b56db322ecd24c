# M31 gate against the product singles buffer, run by dv/formal/equiv/run.sh
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_ram_1r1w_free.sv kgl_admit_buffer.sv kgl_admit_buffer_gate.sv kgl_admit_buffer_m31_miter.sv --top kgl_admit_buffer_m31_miter
# The RAM read data is made free before prep, so that it stays free
setundef -undriven -anyseq
prep -top kgl_admit_buffer_m31_miter

[files]
rtl/kgl_pkg.sv
rtl/core/kgl_admit_buffer.sv
dv/formal/equiv/kgl_ram_1r1w_free.sv
dv/formal/equiv/kgl_admit_buffer_m31_miter.sv
kgl_admit_buffer_gate.sv $EQUIV_GATE
