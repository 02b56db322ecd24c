// Checker bind for the snapshot capture

bind kgl_snapshot kgl_snapshot_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_kgl_snapshot_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ring_write_s4           (ring_write_s4),
    .ring_write_seq          (token_s4.seq),
    .fresh_s4                (fresh_s4),
    .hitdet_cft_search_start (hitdet_cft_search_start),
    .hitdet_cft_search_seq   (hitdet_cft_search_seq),
    .hit_ended               (hit_ended),
    .requested_q             (requested_q),
    .leaving_pre             (leaving_q.pre),
    .copy_start              (copy_start),
    .copy_length             (leaving_q.length),
    .copy_read               (copy_read),
    .copy_source_q           (copy_source_q),
    .copy_left_q             (copy_left_q),
    .copy_write_q            (copy_write_q),
    .fill_q                  (fill_q),
    .free_q                  (free_q),
    .head_q                  (head_q),
    .queue_ready             (queue_ready),
    .queue_valid             (queue_valid),
    .queue_count             (queue_count),
    .queue_head_length       (queue_head.length),
    .snapshot_ctrl_drop      (snapshot_ctrl_drop),
    .lane_egress_snap_valid  (lane_egress_snap_valid),
    .lane_egress_snap_desc   (lane_egress_snap_desc),
    .egress_lane_snap_pop    (egress_lane_snap_pop),
    .egress_lane_snap_read   (egress_lane_snap_read),
    .egress_lane_snap_address(egress_lane_snap_address)
);
