// Synthesizable RTL, paths relative to the repository root
// package
rtl/kgl_pkg.sv
// common
rtl/common/kgl_reset_sync.sv
rtl/common/kgl_skid.sv
rtl/common/kgl_fifo.sv
rtl/common/kgl_rr_arb.sv
rtl/common/kgl_ram_1r1w.sv
rtl/common/kgl_ram_1rw.sv
// shared units
rtl/core/kgl_build_anger.sv
rtl/core/kgl_build_tables.sv
rtl/core/kgl_blockbuild.sv
rtl/core/kgl_admit_buffer.sv
rtl/core/kgl_admit.sv
