# M05 gate against the product APB slave, run by dv/formal/equiv/run.sh
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_ctrl_apb.sv kgl_ctrl_apb_gate.sv kgl_ctrl_apb_m05_miter.sv --top kgl_ctrl_apb_m05_miter
prep -top kgl_ctrl_apb_m05_miter
memory_map -rom-only

[files]
rtl/kgl_pkg.sv
rtl/ctrl/kgl_ctrl_apb.sv
dv/formal/equiv/kgl_ctrl_apb_m05_miter.sv
kgl_ctrl_apb_gate.sv $EQUIV_GATE
