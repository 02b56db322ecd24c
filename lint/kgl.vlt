`verilator_config

// The packages hold constants for every unit, so a lint top that is
// only part of the design leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/kgl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lane/kgl_lane_pkg.sv"

// The synchronizer flops are the reset source and a shift register at once,
// which is the purpose of the module.
lint_off -rule SYNCASYNCNET -file "*rtl/common/kgl_reset_sync.sv"
