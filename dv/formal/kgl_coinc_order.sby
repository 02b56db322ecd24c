# The prompt kgl_coinc_window at 4 blocks reports only candidate pairs, in stream order of B and then of A, so never a pair twice. Bounded at depth 20.
[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_skid.sv kgl_coinc_best.sv kgl_coinc_window.sv kgl_formal_reset.sv kgl_coinc_order_top.sv --top kgl_coinc_order_top
prep -top kgl_coinc_order_top

[files]
rtl/kgl_pkg.sv
rtl/common/kgl_skid.sv
rtl/core/kgl_coinc_best.sv
rtl/core/kgl_coinc_window.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_coinc_order_top.sv
