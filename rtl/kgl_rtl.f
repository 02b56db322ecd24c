// Synthesizable RTL, paths relative to the repository root
// package
rtl/kgl_pkg.sv
rtl/lane/kgl_lane_pkg.sv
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
rtl/core/kgl_merge_node.sv
rtl/core/kgl_merge.sv
rtl/core/kgl_cascade_send.sv
rtl/core/kgl_cascade_receive.sv
rtl/core/kgl_cascade_ring.sv
rtl/core/kgl_cascade.sv
rtl/core/kgl_coinc_best.sv
rtl/core/kgl_coinc_window.sv
rtl/core/kgl_coinc_delay.sv
rtl/core/kgl_coinc.sv
rtl/core/kgl_egress_pick.sv
rtl/core/kgl_egress_coinc_queue.sv
rtl/core/kgl_egress_singles_queue.sv
rtl/core/kgl_egress_singles_sched.sv
rtl/core/kgl_egress_snap_sched.sv
rtl/core/kgl_egress_class_sched.sv
rtl/core/kgl_egress_issue.sv
rtl/core/kgl_egress.sv
// lane
rtl/lane/kgl_ingress.sv
rtl/lane/kgl_mwd.sv
rtl/lane/kgl_arrival.sv
rtl/lane/kgl_shaper.sv
rtl/lane/kgl_cft.sv
rtl/lane/kgl_hitdet.sv
rtl/lane/kgl_hit_record.sv
rtl/lane/kgl_snapshot.sv
rtl/lane/kgl_lane.sv
// control
rtl/ctrl/kgl_ctrl_apb.sv
rtl/ctrl/kgl_ctrl_regs.sv
rtl/ctrl/kgl_ctrl_block.sv
rtl/ctrl/kgl_ctrl_time.sv
rtl/ctrl/kgl_ctrl_event_bank.sv
rtl/ctrl/kgl_ctrl_counters.sv
rtl/ctrl/kgl_ctrl_frame.sv
rtl/ctrl/kgl_ctrl_casc.sv
rtl/ctrl/kgl_ctrl.sv
// top
rtl/top/kgl_top.sv
