// Assertions for kgl_coinc
module kgl_coinc_chk
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input kgl_coinc_cfg_t                                     ctrl_coinc_cfg,
    input logic              [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] ctrl_coinc_pair_map,
    input logic                                               merge_coinc_single_valid,
    input kgl_single_t                                        merge_coinc_single,
    input logic                                               coinc_merge_single_ready,
    input kgl_time_t                                          merge_coinc_progress,
    input logic                                               coinc_egress_prompt_valid,
    input kgl_coinc_t                                         coinc_egress_prompt,
    input logic                                               egress_coinc_prompt_ready,
    input logic                                               coinc_egress_delayed_valid,
    input kgl_coinc_t                                         coinc_egress_delayed,
    input logic                                               egress_coinc_delayed_ready,
    input kgl_coinc_events_t                                  coinc_ctrl_events,
    input logic                                               coinc_ctrl_idle
);

  kgl_time_t              delay_time;
  logic        [DT_W-1:0] window;
  logic        [DT_W-1:0] prompt_difference;
  logic        [DT_W-1:0] delayed_difference;
  logic signed [DT_W-1:0] delayed_signed;
  kgl_time_t              copy_time;
  kgl_time_t              delayed_later;
  logic                   prompt_sent;
  logic                   delayed_sent;
  logic                   prompt_seen_q;
  kgl_time_t              prompt_last_q;
  logic                   delayed_seen_q;
  kgl_time_t              delayed_last_q;

  assign delay_time = kgl_time_t'({ctrl_coinc_cfg.delay, FRACTION_W'(0)});
  assign window = DT_W'(ctrl_coinc_cfg.window);
  assign prompt_sent = coinc_egress_prompt_valid && egress_coinc_prompt_ready;
  assign delayed_sent = coinc_egress_delayed_valid && egress_coinc_delayed_ready;

  assign prompt_difference = coinc_egress_prompt.single_b.time_stamp[DT_W-1:0] -
      coinc_egress_prompt.single_a.time_stamp[DT_W-1:0];
  assign copy_time = coinc_egress_delayed.single_a.time_stamp + delay_time;
  assign delayed_difference = coinc_egress_delayed.single_b.time_stamp[DT_W-1:0] -
      copy_time[DT_W-1:0];
  assign delayed_signed = coinc_egress_delayed.time_difference;
  assign delayed_later = time_before(
      copy_time, coinc_egress_delayed.single_b.time_stamp
  ) ? coinc_egress_delayed.single_b.time_stamp : copy_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_seen_q  <= 1'b0;
      prompt_last_q  <= '0;
      delayed_seen_q <= 1'b0;
      delayed_last_q <= '0;
    end else begin
      if (prompt_sent) begin
        prompt_seen_q <= 1'b1;
        prompt_last_q <= coinc_egress_prompt.single_b.time_stamp;
      end
      if (delayed_sent) begin
        delayed_seen_q <= 1'b1;
        delayed_last_q <= delayed_later;
      end
      if (coinc_ctrl_idle) begin
        prompt_seen_q  <= 1'b0;
        delayed_seen_q <= 1'b0;
      end
    end
  end

  // Handshakes
  a_prompt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_prompt_valid && !egress_coinc_prompt_ready |=> coinc_egress_prompt_valid);
  a_prompt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_prompt_valid && !egress_coinc_prompt_ready |=> $stable(
      coinc_egress_prompt
  ));
  a_delayed_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_delayed_valid && !egress_coinc_delayed_ready |=> coinc_egress_delayed_valid);
  a_delayed_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_delayed_valid && !egress_coinc_delayed_ready |=>
      $stable(
      coinc_egress_delayed
  ));

  // Prompt records
  a_prompt_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_prompt_valid |-> !coinc_egress_prompt.delayed &&
      coinc_egress_prompt.single_a.block != coinc_egress_prompt.single_b.block);
  a_prompt_difference :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_prompt_valid |-> coinc_egress_prompt.time_difference == prompt_difference &&
      prompt_difference <= window);
  a_prompt_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prompt_sent && prompt_seen_q |->
      !time_before(
      coinc_egress_prompt.single_b.time_stamp, prompt_last_q
  ));

  // Prompt records in merged order of B, then of A, so no pair comes twice
  kgl_time_t prompt_last_a_q;
  logic [BLOCK_W-1:0] prompt_last_block_a_q;
  logic [BLOCK_W-1:0] prompt_last_block_b_q;
  logic prompt_b_after;
  logic prompt_b_same;
  logic prompt_a_after;

  always_ff @(posedge clk) begin
    if (prompt_sent) begin
      prompt_last_a_q       <= coinc_egress_prompt.single_a.time_stamp;
      prompt_last_block_a_q <= coinc_egress_prompt.single_a.block;
      prompt_last_block_b_q <= coinc_egress_prompt.single_b.block;
    end
  end

  assign prompt_b_same = (coinc_egress_prompt.single_b.time_stamp == prompt_last_q) &&
      (coinc_egress_prompt.single_b.block == prompt_last_block_b_q);
  assign prompt_b_after = time_before(
      prompt_last_q, coinc_egress_prompt.single_b.time_stamp
  ) || ((coinc_egress_prompt.single_b.time_stamp == prompt_last_q) &&
        (coinc_egress_prompt.single_b.block > prompt_last_block_b_q));
  assign prompt_a_after = time_before(
      prompt_last_a_q, coinc_egress_prompt.single_a.time_stamp
  ) || ((coinc_egress_prompt.single_a.time_stamp == prompt_last_a_q) &&
        (coinc_egress_prompt.single_a.block > prompt_last_block_a_q));

  a_prompt_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      prompt_sent && prompt_seen_q |-> prompt_b_after || (prompt_b_same && prompt_a_after));

  // Delayed records
  a_delayed_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_delayed_valid |-> coinc_egress_delayed.delayed &&
      coinc_egress_delayed.single_a.block < coinc_egress_delayed.single_b.block);
  a_delayed_difference :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_delayed_valid |-> coinc_egress_delayed.time_difference == delayed_difference &&
      delayed_signed <= $signed(
      window
  ) && delayed_signed >= -$signed(
      window
  ));
  a_delayed_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      delayed_sent && delayed_seen_q |-> !time_before(
      delayed_later, delayed_last_q
  ));

  // Counter strobes
  a_killed_range :
  assert property (@(posedge clk) disable iff (!rst_n) coinc_ctrl_events.killed != 2'd3);
  a_record_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) coinc_ctrl_events.prompt == $past(
      prompt_sent
  ) && coinc_ctrl_events.delayed == $past(
      delayed_sent
  ));

  // Idle, known values and reset
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_ctrl_idle |-> !coinc_egress_prompt_valid && !coinc_egress_delayed_valid);
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        coinc_merge_single_ready,
        coinc_egress_prompt_valid,
        coinc_egress_delayed_valid,
        coinc_ctrl_events,
        coinc_ctrl_idle
      }
  ));
  // Under a random initial state the synchronized reset can start low with no
  // falling edge, so reset values are only checked once a reset edge was seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !coinc_merge_single_ready && !coinc_egress_prompt_valid &&
      !coinc_egress_delayed_valid);

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_coinc_pair_map, merge_coinc_single_valid, merge_coinc_single,
                           merge_coinc_progress};

endmodule
