# kgl_rr_arb with 5 requesters grants at most one requester, only a requester, and a steady one within 5 accepted grants. Proved by k-induction at depth 4.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -G N=5 kgl_rr_arb.sv kgl_formal_reset.sv kgl_rr_arb_grant_top.sv --top kgl_rr_arb_grant_top
prep -top kgl_rr_arb_grant_top

[files]
rtl/common/kgl_rr_arb.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_rr_arb_grant_top.sv
