# The delayed kgl_coinc_window at 2 blocks under all pairs, with three singles and their copies, reports exactly the pairs of a copy A and an original B of a higher block within the window, with t(B) - t(A) - DELAY, once each and in stream order of the later item and then the earlier. Bounded at depth 21.
[options]
mode bmc
depth 21

[engines]
smtbmc bitwuzla

[script]
read_slang -G POLICY=0 -G DELAYED=1 -G NUM_BLOCKS=2 -G SINGLES=3 kgl_pkg.sv kgl_skid.sv kgl_coinc_best.sv kgl_coinc_window.sv kgl_formal_reset.sv kgl_formal_stream.sv kgl_formal_policy.sv kgl_formal_pairs.sv kgl_coinc_policy_top.sv --top kgl_coinc_policy_top
prep -top kgl_coinc_policy_top

[files]
rtl/kgl_pkg.sv
rtl/common/kgl_skid.sv
rtl/core/kgl_coinc_best.sv
rtl/core/kgl_coinc_window.sv
dv/formal/kgl_formal_reset.sv
dv/formal/kgl_formal_stream.sv
dv/formal/kgl_formal_policy.sv
dv/formal/kgl_formal_pairs.sv
dv/formal/kgl_coinc_policy_top.sv
