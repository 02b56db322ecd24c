# M26 gate against the product table unit, run by dv/formal/equiv/run.sh
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_ram_1rw_free.sv kgl_build_tables.sv kgl_build_tables_gate.sv kgl_build_tables_m26_miter.sv --top kgl_build_tables_m26_miter
# The RAM read data is made free before prep, so that it stays free
setundef -undriven -anyseq
prep -top kgl_build_tables_m26_miter
memory_map -rom-only

[files]
rtl/kgl_pkg.sv
rtl/core/kgl_build_tables.sv
dv/formal/equiv/kgl_ram_1rw_free.sv
dv/formal/equiv/kgl_build_tables_m26_miter.sv
kgl_build_tables_gate.sv $EQUIV_GATE
