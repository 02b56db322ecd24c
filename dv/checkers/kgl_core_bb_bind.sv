// Checker binds of the block builder and admission

// The block builder checker sits in kgl_top, where it also sees the time base
bind kgl_top kgl_blockbuild_chk #(
    .NUM_BLOCKS(NUM_BLOCKS)
) u_blockbuild_chk (
    .clk                      (clk),
    .rst_n                    (rst_sync_n),
    .ctrl_time_count          (ctrl_lane_time_count),
    .ctrl_time_step           (ctrl_lane_time_step),
    .lane_build_hit_valid     (lane_build_hit_valid),
    .intake_skid_ready        (u_blockbuild.intake_skid_ready),
    .tables_position_write    (u_blockbuild.u_tables.position_write_q),
    .tables_position_lookup   (u_blockbuild.u_tables.lookup_position_read),
    .tables_calibration_write (u_blockbuild.u_tables.calibration_write_q),
    .tables_calibration_lookup(u_blockbuild.u_tables.lookup_calibration_read),
    .build_admit_single_valid (build_admit_single_valid),
    .build_admit_single       (build_admit_single),
    .build_ctrl_event         (build_ctrl_event),
    .build_ctrl_idle          (build_ctrl_idle)
);

bind kgl_admit kgl_admit_chk #(
    .NUM_BLOCKS (NUM_BLOCKS),
    .MERGE_DEPTH(MERGE_DEPTH)
) u_admit_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctrl_admit_horizon      (ctrl_admit_horizon),
    .ctrl_admit_share_cfg    (ctrl_admit_share_cfg),
    .build_admit_single_valid(build_admit_single_valid),
    .admit_merge_head_valid  (admit_merge_head_valid),
    .admit_merge_head        (admit_merge_head),
    .admit_merge_pending     (admit_merge_pending),
    .merge_admit_pop_valid   (merge_admit_pop_valid),
    .merge_admit_pop_block   (merge_admit_pop_block),
    .admit_ctrl_event        (admit_ctrl_event),
    .admit_ctrl_idle         (admit_ctrl_idle),
    .buffer_offer_valid      (u_buffer.admit_buffer_offer_valid),
    .buffer_accept           (u_buffer.accept),
    .buffer_offer_block      (u_buffer.admit_buffer_offer.block),
    .buffer_alloc_entry      (u_buffer.alloc_entry),
    .buffer_release_entry    (u_buffer.release_entry),
    .buffer_fresh            (u_buffer.fresh_q),
    .buffer_free_count       (u_buffer.free_count_q),
    .buffer_occupied         (u_buffer.occupied_q),
    .buffer_occupancy        (u_buffer.occupancy_q),
    .buffer_charged_total    (u_buffer.charged_total_q),
    .buffer_charged          (u_buffer.charged_q),
    .buffer_second_valid     (u_buffer.second_valid_q),
    .buffer_second           (u_buffer.second_q)
);
