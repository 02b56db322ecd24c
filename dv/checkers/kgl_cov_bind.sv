// Cover point binds, compiled into the coverage builds only

bind kgl_top kgl_top_cov #(
    .NUM_BLOCKS(NUM_BLOCKS)
) u_kgl_top_cov (
    .clk                       (clk),
    .rst_sync_n                (rst_sync_n),
    .apb_psel                  (apb_psel),
    .apb_penable               (apb_penable),
    .m_axis_tvalid             (m_axis_tvalid),
    .m_axis_tready             (m_axis_tready),
    .m_axis_tlast              (m_axis_tlast),
    .lane_tag                  (lane_tag),
    .lane_valid                (lane_valid),
    .ctrl_lane_time_step       (ctrl_lane_time_step),
    .lane_ctrl_commit_ack      (lane_ctrl_commit_ack),
    .lane_ctrl_events          (lane_ctrl_events),
    .lane_build_hit_valid      (lane_build_hit_valid),
    .lane_build_hit            (lane_build_hit),
    .build_ctrl_event          (build_ctrl_event),
    .admit_ctrl_event          (admit_ctrl_event),
    .admit_merge_head_valid    (admit_merge_head_valid),
    .admit_merge_pending       (admit_merge_pending),
    .merge_casc_single_valid   (merge_casc_single_valid),
    .merge_casc_single         (merge_casc_single),
    .casc_merge_single_ready   (casc_merge_single_ready),
    .ctrl_coinc_cfg            (ctrl_coinc_cfg),
    .ctrl_coinc_pair_map       (ctrl_coinc_pair_map),
    .coinc_egress_prompt_valid (coinc_egress_prompt_valid),
    .coinc_egress_prompt       (coinc_egress_prompt),
    .egress_coinc_prompt_ready (egress_coinc_prompt_ready),
    .coinc_egress_delayed_valid(coinc_egress_delayed_valid),
    .coinc_egress_delayed      (coinc_egress_delayed),
    .egress_coinc_delayed_ready(egress_coinc_delayed_ready),
    .coinc_ctrl_events         (coinc_ctrl_events),
    .coinc_ctrl_idle           (coinc_ctrl_idle),
    .egress_ctrl_singles_drop  (egress_ctrl_singles_drop)
);

bind kgl_ctrl kgl_ctrl_cov u_kgl_ctrl_cov (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .sync                   (sync),
    .regs_run               (regs_run),
    .status_idle_q          (status_idle_q),
    .ctrl_casc_cfg          (ctrl_casc_cfg),
    .casc_ctrl_status       (casc_ctrl_status),
    .egress_ctrl_frame_taken(egress_ctrl_frame_taken)
);

bind kgl_ctrl_frame kgl_ctrl_frame_cov u_kgl_ctrl_frame_cov (
    .clk                (clk),
    .rst_n              (rst_n),
    .time_frame_boundary(time_frame_boundary),
    .next_valid_q       (next_valid_q)
);

bind kgl_ctrl_apb kgl_ctrl_apb_cov #(
    .NUM_BLOCKS(NUM_BLOCKS)
) u_kgl_ctrl_apb_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .decode_q          (decode_q),
    .check_q           (check_q),
    .apb_pslverr       (apb_pslverr),
    .aligned           (aligned),
    .block_page        (block_page),
    .block_index       (block_index),
    .mapped_s2_q       (mapped_s2_q),
    .write_q           (write_q),
    .read_only_s2_q    (read_only_s2_q),
    .strobe_q          (strobe_q),
    .coinc_bad         (coinc_bad),
    .slack_bad         (slack_bad),
    .table_data_s2_q   (table_data_s2_q),
    .table_bad         (table_bad),
    .error_q           (error_q),
    .run_static_write_q(run_static_write_q)
);

bind kgl_hitdet kgl_hitdet_cov u_kgl_hitdet_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctrl_lane_cfg (ctrl_lane_cfg),
    .state_now     (state_now),
    .open_hit      (open_hit),
    .pileup_arrival(pileup_arrival),
    .drain_arrival (drain_arrival),
    .heff_q        (heff_q),
    .busy_left_q   (busy_left_q)
);

bind kgl_snapshot kgl_snapshot_cov u_kgl_snapshot_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctrl_lane_cfg(ctrl_lane_cfg),
    .hit_offered  (hit_offered),
    .prescale_take(prescale_take),
    .copy_start   (copy_start),
    .resolve      (resolve),
    .window_broken(leaving_q.broken),
    .room         (room),
    .queue_ready  (queue_ready),
    .cfg_pre_q    (cfg_pre_q),
    .cfg_post_q   (cfg_post_q)
);

bind kgl_lane kgl_lane_cov u_kgl_lane_cov (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_lane_cfg       (ctrl_lane_cfg),
    .lane_ctrl_events    (lane_ctrl_events),
    .lane_build_hit_valid(lane_build_hit_valid),
    .lane_build_hit      (lane_build_hit)
);

// The line itself is the coincidence checker's own model
bind kgl_coinc kgl_coinc_cov u_kgl_coinc_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .delayed_enable   (cfg_q.delayed_enable),
    .delay_valid      (delayed_valid),
    .delay_ready      (delayed_ready),
    .delay_single     (delayed_single),
    .delay_copy       (delayed_copy),
    .delay_stream_time(delayed_time),
    .line_full        (u_kgl_coinc_chk.line_full),
    .line_oldest      (u_kgl_coinc_chk.line_oldest)
);

bind kgl_egress_singles_sched kgl_egress_singles_sched_cov #(
    .NUM_BLOCKS(NUM_BLOCKS)
) u_kgl_egress_singles_sched_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .weight     (weight),
    .send       (send),
    .block      (block),
    .round_q    (round_q),
    .block_round(block_round)
);

bind kgl_egress_snap_sched kgl_egress_snap_sched_cov #(
    .NUM_BLOCKS(NUM_BLOCKS)
) u_kgl_egress_snap_sched_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .queue_ready (queue_ready),
    .pick_found  (pick_found),
    .lane_valid_q(lane_valid_q),
    .in_flight_q (in_flight_q),
    .holding     (holding)
);

bind kgl_cascade_send kgl_cascade_cov u_kgl_cascade_cov (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .send_drop                 (event_tx_drop),
    .send_progress_start       (start_progress),
    .send_fifo_empty           (fifo_empty),
    .receive_split             (1'b0),
    .receive_gap               (1'b0),
    .receive_lost              ('0),
    .receive_full              (1'b0),
    .ring_late                 (1'b0),
    .ring_timeout              (1'b0),
    .ring_remote_progress_valid(1'b0),
    .ring_gap_merge            (1'b0),
    .ring_gap_expire           (1'b0),
    .ring_both_heads           (1'b0),
    .ring_equal_times          (1'b0),
    .ring_local_stalled        (1'b0)
);

bind kgl_cascade_receive kgl_cascade_cov u_kgl_cascade_cov (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .send_drop                 (1'b0),
    .send_progress_start       (1'b0),
    .send_fifo_empty           (1'b1),
    .receive_split             (split),
    .receive_gap               (gap_valid),
    .receive_lost              (event_rx_lost),
    .receive_full              (count_q == COUNT_W'(DEPTH)),
    .ring_late                 (1'b0),
    .ring_timeout              (1'b0),
    .ring_remote_progress_valid(1'b0),
    .ring_gap_merge            (1'b0),
    .ring_gap_expire           (1'b0),
    .ring_both_heads           (1'b0),
    .ring_equal_times          (1'b0),
    .ring_local_stalled        (1'b0)
);

bind kgl_cascade_ring kgl_cascade_cov u_kgl_cascade_cov (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .send_drop                 (1'b0),
    .send_progress_start       (1'b0),
    .send_fifo_empty           (1'b1),
    .receive_split             (1'b0),
    .receive_gap               (1'b0),
    .receive_lost              ('0),
    .receive_full              (1'b0),
    .ring_late                 (event_rx_late),
    .ring_timeout              (timeout),
    .ring_remote_progress_valid(remote_usable),
    .ring_gap_merge            (add && !free_found && !clear),
    .ring_gap_expire           (|expire && !clear),
    .ring_both_heads           (stage1_run && local_present && remote_live),
    .ring_equal_times          (local_time == remote_time),
    .ring_local_stalled        (local_valid && !local_ready)
);
