// Assertions for kgl_merge
module kgl_merge_chk
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic                         clk,
    input logic                         rst_n,
    input kgl_count_t                   ctrl_merge_horizon,
    input logic        [NUM_BLOCKS-1:0] admit_merge_head_valid,
    input kgl_single_t [NUM_BLOCKS-1:0] admit_merge_head,
    input logic        [NUM_BLOCKS-1:0] admit_merge_pending,
    input logic                         merge_admit_pop_valid,
    input logic        [   BLOCK_W-1:0] merge_admit_pop_block,
    input logic                         merge_coinc_single_valid,
    input kgl_single_t                  merge_coinc_single,
    input logic                         coinc_merge_single_ready,
    input kgl_time_t                    merge_coinc_progress,
    input logic                         merge_egress_single_valid,
    input kgl_single_t                  merge_egress_single,
    input logic                         merge_ctrl_idle
);

  localparam int unsigned INDEX_W = $clog2(NUM_BLOCKS);

  logic                      release_now;
  logic                      horizon_jump;
  kgl_count_t                horizon_q;
  logic                      last_valid_q;
  kgl_time_t                 last_time_q;
  logic        [BLOCK_W-1:0] last_block_q;
  logic                      key_after_last;
  kgl_time_t                 progress_q;
  logic        [        1:0] settle_q;
  logic                      popped_q;
  logic        [BLOCK_W-1:0] popped_block_q;
  kgl_time_t                 popped_time_q;
  kgl_single_t               next_head;
  logic                      next_head_valid;

  assign release_now = merge_coinc_single_valid && coinc_merge_single_ready;

  // The horizon steps by at most one unless a sync loaded the time base
  assign horizon_jump = (ctrl_merge_horizon != horizon_q) &&
      (ctrl_merge_horizon != horizon_q + 1'b1);

  assign key_after_last = time_before(
      last_time_q, merge_coinc_single.time_stamp
  ) ||
      ((last_time_q == merge_coinc_single.time_stamp) && (merge_coinc_single.block > last_block_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_q      <= '0;
      last_valid_q   <= 1'b0;
      last_time_q    <= '0;
      last_block_q   <= '0;
      progress_q     <= '0;
      settle_q       <= '0;
      popped_q       <= 1'b0;
      popped_block_q <= '0;
      popped_time_q  <= '0;
    end else begin
      horizon_q <= ctrl_merge_horizon;
      if (horizon_jump) begin
        last_valid_q <= 1'b0;
      end else if (release_now) begin
        last_valid_q <= 1'b1;
        last_time_q  <= merge_coinc_single.time_stamp;
        last_block_q <= merge_coinc_single.block;
      end
      progress_q <= merge_coinc_progress;
      if (horizon_jump) begin
        settle_q <= '0;
      end else if (settle_q != 2'd3) begin
        settle_q <= settle_q + 1'b1;
      end
      popped_q       <= merge_admit_pop_valid;
      popped_block_q <= merge_admit_pop_block;
      popped_time_q  <= admit_merge_head[INDEX_W'(merge_admit_pop_block)].time_stamp;
    end
  end

  assign next_head_valid = admit_merge_head_valid[INDEX_W'(popped_block_q)];
  assign next_head       = admit_merge_head[INDEX_W'(popped_block_q)];

  // Merged order: time, then block, never the same single twice
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_now && last_valid_q && !horizon_jump |-> key_after_last);

  // Release rule and progress
  a_released_below_horizon :
  assert property (@(posedge clk) disable iff (!rst_n) release_now |-> count_before(
      merge_coinc_single.time_stamp[TIME_W-1-:SAMPLE_COUNT_W], ctrl_merge_horizon
  ));
  a_progress_below_offered :
  assert property (@(posedge clk) disable iff (!rst_n) merge_coinc_single_valid |-> time_before(
      merge_coinc_progress, merge_coinc_single.time_stamp
  ));
  a_progress_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      settle_q == 2'd3 && !horizon_jump |-> !time_before(
      merge_coinc_progress, progress_q
  ));

  // Handshakes
  a_single_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_coinc_single_valid && !coinc_merge_single_ready |=> merge_coinc_single_valid);
  a_single_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_coinc_single_valid && !coinc_merge_single_ready |=> $stable(
      merge_coinc_single
  ));
  a_egress_copy :
  assert property (@(posedge clk) disable iff (!rst_n) merge_egress_single_valid == $past(
      release_now
  ));
  a_egress_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_egress_single_valid |-> merge_egress_single == $past(
      merge_coinc_single
  ));

  // Pops
  a_pop_block_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_admit_pop_valid |-> int'(merge_admit_pop_block) < NUM_BLOCKS);
  a_pop_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_admit_pop_valid |-> admit_merge_head_valid[INDEX_W'(merge_admit_pop_block)]);

  // What the merge expects of kgl_admit
  a_admit_next_head_later :
  assert property (@(posedge clk) disable iff (!rst_n) popped_q && next_head_valid |-> time_before(
      popped_time_q, next_head.time_stamp
  ));
  a_admit_head_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_admit_pop_valid |->
      admit_merge_head[INDEX_W'(merge_admit_pop_block)].block == merge_admit_pop_block);

  // Idle and known outputs
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_ctrl_idle |-> !merge_coinc_single_valid);
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {merge_admit_pop_valid, merge_coinc_single_valid, merge_egress_single_valid, merge_ctrl_idle}
  ));
  a_known_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(merge_coinc_progress));

  // Reset
  // Under a random initial state the synchronized reset can start low with no
  // falling edge, so reset values are only checked once a reset edge was seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !merge_admit_pop_valid && !merge_coinc_single_valid &&
      !merge_egress_single_valid);

  logic unused_inputs;
  assign unused_inputs = ^admit_merge_pending;

endmodule
