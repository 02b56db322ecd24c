// Checker binds for the common wrappers

bind kgl_reset_sync kgl_reset_sync_chk #(
    .STAGES(STAGES)
) u_kgl_reset_sync_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);

bind kgl_skid kgl_skid_chk #(
    .WIDTH(WIDTH)
) u_kgl_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind kgl_fifo kgl_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_kgl_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .full     (full),
    .empty    (empty)
);

bind kgl_rr_arb kgl_rr_arb_chk #(
    .N(N)
) u_kgl_rr_arb_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (request),
    .grant       (grant),
    .grant_index (grant_index),
    .grant_valid (grant_valid),
    .grant_accept(grant_accept)
);

bind kgl_ram_1r1w kgl_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_kgl_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);

bind kgl_ram_1rw kgl_ram_1rw_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_kgl_ram_1rw_chk (
    .clk    (clk),
    .en     (en),
    .wr_en  (wr_en),
    .addr   (addr),
    .wr_data(wr_data),
    .rd_data(rd_data)
);
