# kgl_skid against a reference queue: order, nothing lost or repeated, two words held, in_ready. Proved by k-induction at depth 8.
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -G SKID=1 -G DEPTH=2 kgl_skid.sv kgl_formal_reset.sv kgl_queue_order_top.sv --top kgl_queue_order_top
prep -top kgl_queue_order_top

[files]
rtl/common/kgl_skid.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_queue_order_top.sv
