# M06 gate against the product shaper, run by dv/formal/equiv/run.sh
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang kgl_pkg.sv kgl_lane_pkg.sv kgl_shaper.sv kgl_shaper_gate.sv kgl_hitdet.sv kgl_hit_record.sv kgl_shaper_m06_miter.sv --top kgl_shaper_m06_miter
prep -top kgl_shaper_m06_miter
memory_map -rom-only

[files]
rtl/kgl_pkg.sv
rtl/lane/kgl_lane_pkg.sv
rtl/lane/kgl_shaper.sv
rtl/lane/kgl_hitdet.sv
rtl/lane/kgl_hit_record.sv
dv/formal/equiv/kgl_shaper_m06_miter.sv
kgl_shaper_gate.sv $EQUIV_GATE
