# kgl_egress_class_sched at 4 blocks never lets singles or snapshots pass a coincidence queue at its high-water mark, and each decision takes one waiting packet. Proved by k-induction at depth 4.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_egress_pick.sv kgl_egress_class_sched.sv kgl_formal_reset.sv kgl_egress_class_top.sv --top kgl_egress_class_top
prep -top kgl_egress_class_top

[files]
rtl/kgl_pkg.sv
rtl/core/kgl_egress_pick.sv
rtl/core/kgl_egress_class_sched.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_egress_class_top.sv
