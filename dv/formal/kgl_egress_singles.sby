# kgl_egress_singles_sched at 4 blocks takes only from a block with a single waiting, whenever its queue has room, and gives the other blocks at most the sum of their weights in singles while a block waits. Proved by k-induction at depth 2.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_fifo.sv kgl_egress_pick.sv kgl_egress_singles_sched.sv kgl_formal_reset.sv kgl_egress_singles_top.sv --top kgl_egress_singles_top
prep -top kgl_egress_singles_top

[files]
rtl/kgl_pkg.sv
rtl/common/kgl_fifo.sv
rtl/core/kgl_egress_pick.sv
rtl/core/kgl_egress_singles_sched.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_egress_singles_top.sv
