// Checker binds for the merge and coincidence units

bind kgl_merge kgl_merge_chk #(
    .NUM_BLOCKS(NUM_BLOCKS)
) u_kgl_merge_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ctrl_merge_horizon       (ctrl_merge_horizon),
    .admit_merge_head_valid   (admit_merge_head_valid),
    .admit_merge_head         (admit_merge_head),
    .admit_merge_pending      (admit_merge_pending),
    .merge_admit_pop_valid    (merge_admit_pop_valid),
    .merge_admit_pop_block    (merge_admit_pop_block),
    .merge_coinc_single_valid (merge_coinc_single_valid),
    .merge_coinc_single       (merge_coinc_single),
    .coinc_merge_single_ready (coinc_merge_single_ready),
    .merge_coinc_progress     (merge_coinc_progress),
    .merge_egress_single_valid(merge_egress_single_valid),
    .merge_egress_single      (merge_egress_single),
    .merge_ctrl_idle          (merge_ctrl_idle)
);

bind kgl_coinc kgl_coinc_chk #(
    .NUM_BLOCKS(NUM_BLOCKS)
) u_kgl_coinc_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctrl_coinc_cfg            (ctrl_coinc_cfg),
    .ctrl_coinc_pair_map       (ctrl_coinc_pair_map),
    .casc_coinc_single_valid   (casc_coinc_single_valid),
    .casc_coinc_single         (casc_coinc_single),
    .coinc_casc_single_ready   (coinc_casc_single_ready),
    .casc_coinc_progress       (casc_coinc_progress),
    .casc_coinc_gap            (casc_coinc_gap),
    .coinc_egress_prompt_valid (coinc_egress_prompt_valid),
    .coinc_egress_prompt       (coinc_egress_prompt),
    .egress_coinc_prompt_ready (egress_coinc_prompt_ready),
    .coinc_egress_delayed_valid(coinc_egress_delayed_valid),
    .coinc_egress_delayed      (coinc_egress_delayed),
    .egress_coinc_delayed_ready(egress_coinc_delayed_ready),
    .coinc_ctrl_events         (coinc_ctrl_events),
    .coinc_ctrl_idle           (coinc_ctrl_idle),
    .cfg                       (cfg_q),
    .pair_map                  (pair_map_q),
    .window_enter              ({u_delayed.enter_s2, u_prompt.enter_s2}),
    .window_enter_single       ({u_delayed.item_s2.single, u_prompt.item_s2.single}),
    .window_enter_copy         ({u_delayed.item_s2.copy, u_prompt.item_s2.copy}),
    .window_enter_time         ({u_delayed.item_s2.stream_time, u_prompt.item_s2.stream_time}),
    .window_idle               ({delayed_idle, prompt_idle}),
    .window_report             ({u_delayed.report_w, u_prompt.report_w}),
    .window_report_ready       ({u_delayed.out_skid_ready, u_prompt.out_skid_ready}),
    .window_report_record      ({u_delayed.record_w, u_prompt.record_w}),
    .window_withheld           ({u_delayed.withheld_w, u_prompt.withheld_w}),
    .window_decided            ({delayed_decided, prompt_decided}),
    .delay_valid               (delayed_valid),
    .delay_ready               (delayed_ready),
    .delay_single              (delayed_single),
    .delay_copy                (delayed_copy),
    .delay_stream_time         (delayed_time),
    .delay_drop                (delay_drop),
    .delay_idle                (delay_idle),
    .delay_offset              (delay_time_q)
);
