// Checker binds for the lane

bind kgl_lane kgl_lane_chk u_kgl_lane_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_lane_time_count (ctrl_lane_time_count),
    .ctrl_lane_time_step  (ctrl_lane_time_step),
    .lane_build_hit_valid (lane_build_hit_valid),
    .lane_build_hit       (lane_build_hit),
    .lane_ctrl_state      (lane_ctrl_state),
    .lane_ctrl_events     (lane_ctrl_events),
    .ctrl_lane_commit     (ctrl_lane_commit),
    .lane_ctrl_commit_ack (lane_ctrl_commit_ack),
    .lane_ctrl_apply      (lane_ctrl_apply),
    .lane_ctrl_idle       (lane_ctrl_idle),
    .ingress_hitdet_locked(ingress_hitdet_locked),
    .ingress_mwd_token_s4 (ingress_mwd_token_s4),
    .ingress_mwd_token_s5 (ingress_mwd_token_s5)
);

bind kgl_hitdet kgl_hitdet_chk u_kgl_hitdet_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ctrl_lane_cfg            (ctrl_lane_cfg),
    .run_arrival              (run_arrival),
    .open_hit                 (open_hit),
    .pileup_arrival           (pileup_arrival),
    .drain_arrival            (drain_arrival),
    .abandon                  (abandon),
    .step                     (step),
    .marker                   (marker),
    .heff_q                   (heff_q),
    .state_q                  (state_q),
    .baseline_phase_q         (baseline_phase_q),
    .shaper_hitdet_base_update(shaper_hitdet_base_update),
    .busy_left_q              (busy_left_q),
    .block_s18                (block_s18),
    .lane_epoch               (lane_epoch),
    .ctrl_lane_time_step      (ctrl_lane_time_step),
    .apply_q                  (apply_q),
    .apply_timed_q            (apply_timed_q),
    .balance_q                (balance_q),
    .dead_owed_q              (dead_owed_q),
    .tick                     (tick),
    .marker_ticks_q           (marker_ticks_q),
    .display_hold_q           (display_hold_q)
);

bind kgl_mwd kgl_mwd_chk u_kgl_mwd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .read_request (read_request),
    .read_zero    (read_zero),
    .write_request(write_request),
    .read_age     ({token_q[15].age, token_q[14].age, token_q[9].age, ingress_mwd_token_s4.age}),
    .write_age    ({token_q[15].age, token_q[10].age, token_s5.age})
);
