// Checker binds for the cascade port

bind kgl_cascade_send kgl_cascade_send_chk #(
    .DEPTH(DEPTH)
) u_kgl_cascade_send_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg),
    .m_casc_tdata   (m_casc_tdata),
    .m_casc_tvalid  (m_casc_tvalid),
    .m_casc_tlast   (m_casc_tlast),
    .m_casc_tready  (m_casc_tready),
    .event_tx_single(event_tx_single),
    .event_tx_drop  (event_tx_drop),
    .idle           (idle),
    .count          (count_q),
    .push           (push),
    .pop            (pop),
    .fifo_full      (fifo_full)
);

bind kgl_cascade_receive kgl_cascade_receive_chk #(
    .DEPTH(DEPTH)
) u_kgl_cascade_receive_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg                  (cfg),
    .s_casc_tready        (s_casc_tready),
    .head_valid           (head_valid),
    .head                 (head),
    .head_pop             (head_pop),
    .remote_progress_valid(remote_progress_valid),
    .remote_progress      (remote_progress),
    .gap_valid            (gap_valid),
    .event_rx_error       (event_rx_error),
    .event_rx_lost        (event_rx_lost),
    .split                (split),
    .peer_idle            (peer_idle),
    .idle                 (idle),
    .count                (count_q),
    .reserved             (reserved_q),
    .write                (write),
    .pop                  (pop)
);

bind kgl_cascade_ring kgl_cascade_ring_chk u_kgl_cascade_ring_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg),
    .now            (now),
    .restart        (restart),
    .local_valid    (local_valid),
    .local_ready    (local_ready),
    .head_valid     (head_valid),
    .head           (head),
    .head_pop       (head_pop),
    .ring_valid     (ring_valid),
    .ring_single    (ring_single),
    .ring_ready     (ring_ready),
    .ring_progress  (ring_progress),
    .gaps           (gaps),
    .event_rx_single(event_rx_single),
    .event_rx_late  (event_rx_late),
    .timeout        (timeout),
    .hold_stored_q  (hold_stored_q)
);
