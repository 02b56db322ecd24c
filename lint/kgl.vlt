`verilator_config

// The shared package holds constants for every unit, so a lint top that is
// only part of the design leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/kgl_pkg.sv"
