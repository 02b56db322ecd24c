# kgl_merge at 4 blocks releases singles in (time, block) order, each once and below the horizon. Bounded at depth 14.
[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_fifo.sv kgl_rr_arb.sv kgl_merge_node.sv kgl_merge.sv kgl_formal_reset.sv kgl_merge_order_top.sv --top kgl_merge_order_top
prep -top kgl_merge_order_top

[files]
rtl/kgl_pkg.sv
rtl/common/kgl_fifo.sv
rtl/common/kgl_rr_arb.sv
rtl/core/kgl_merge_node.sv
rtl/core/kgl_merge.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_merge_order_top.sv
