// Checkers and their binds, paths relative to the repository root
dv/checkers/kgl_reset_sync_chk.sv
dv/checkers/kgl_skid_chk.sv
dv/checkers/kgl_fifo_chk.sv
dv/checkers/kgl_rr_arb_chk.sv
dv/checkers/kgl_ram_1r1w_chk.sv
dv/checkers/kgl_ram_1rw_chk.sv
dv/checkers/kgl_common_bind.sv
dv/checkers/kgl_blockbuild_chk.sv
dv/checkers/kgl_admit_chk.sv
dv/checkers/kgl_core_bb_bind.sv
dv/checkers/kgl_egress_chk.sv
dv/checkers/kgl_egress_bind.sv
dv/checkers/kgl_mwd_chk.sv
dv/checkers/kgl_hitdet_chk.sv
dv/checkers/kgl_hitdet_input_chk.sv
dv/checkers/kgl_lane_chk.sv
dv/checkers/kgl_lane_bind.sv
dv/checkers/kgl_snapshot_chk.sv
dv/checkers/kgl_snapshot_bind.sv
dv/checkers/kgl_ctrl_chk.sv
dv/checkers/kgl_ctrl_bind.sv
dv/checkers/kgl_merge_chk.sv
dv/checkers/kgl_coinc_chk.sv
dv/checkers/kgl_core_mc_bind.sv
dv/checkers/kgl_cascade_send_chk.sv
dv/checkers/kgl_cascade_receive_chk.sv
dv/checkers/kgl_cascade_ring_chk.sv
dv/checkers/kgl_cascade_bind.sv
dv/checkers/kgl_top_chk.sv
