# kgl_egress_issue at 4 blocks holds tvalid and the beat until tready and sends packets whole, in decision order and never interleaved. Bounded at depth 16.
[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_fifo.sv kgl_egress_issue.sv kgl_formal_reset.sv kgl_egress_issue_top.sv --top kgl_egress_issue_top
prep -top kgl_egress_issue_top

[files]
rtl/kgl_pkg.sv
rtl/common/kgl_fifo.sv
rtl/core/kgl_egress_issue.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_egress_issue_top.sv
