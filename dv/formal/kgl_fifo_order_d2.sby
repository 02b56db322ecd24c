# kgl_fifo at depth 2 against a reference queue: order, nothing lost or repeated, flags. Proved by k-induction at depth 8.
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -G SKID=0 -G DEPTH=2 kgl_fifo.sv kgl_formal_reset.sv kgl_queue_order_top.sv --top kgl_queue_order_top
prep -top kgl_queue_order_top

[files]
rtl/common/kgl_fifo.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_queue_order_top.sv
