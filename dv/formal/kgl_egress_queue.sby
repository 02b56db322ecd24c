# kgl_egress_coinc_queue with 4 records reads records in arrival order, and its pending, urgent and ready flags follow the records held. Bounded at depth 14.
[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_ram_1r1w.sv kgl_egress_coinc_queue.sv kgl_formal_reset.sv kgl_egress_queue_top.sv --top kgl_egress_queue_top
prep -top kgl_egress_queue_top

[files]
rtl/kgl_pkg.sv
rtl/common/kgl_ram_1r1w.sv
rtl/core/kgl_egress_coinc_queue.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_egress_queue_top.sv
