# The prompt kgl_coinc_window at 4 blocks under highest energy reports exactly the candidate pairs whose singles are each other's highest-energy partner, the earlier winning a tie, once each and in merged order, and kills every other candidate. Bounded at depth 20.
[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -G POLICY=2 kgl_pkg.sv kgl_skid.sv kgl_coinc_best.sv kgl_coinc_window.sv kgl_formal_reset.sv kgl_formal_stream.sv kgl_formal_policy.sv kgl_formal_pairs.sv kgl_coinc_policy_top.sv --top kgl_coinc_policy_top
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
