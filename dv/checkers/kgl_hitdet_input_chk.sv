// Inputs of kgl_hitdet that the shaper equivalence proof takes as given
module kgl_hitdet_input_chk
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input kgl_lane_cfg_t ctrl_lane_cfg,
    input kgl_lane_token_t mwd_lane_token_s15,
    input kgl_block_state_e state_q,
    input logic [2:0] leave_q,
    input logic hitdet_shaper_pick_start
);

  localparam int unsigned LENGTHS_W = 1 + 3 * WINDOW_W + GAP_W + CFT_DELAY_W + HOLDOFF_W;

  function automatic logic [LENGTHS_W-1:0] lengths(input kgl_lane_cfg_t cfg);
    return {cfg.double_mwd, cfg.m1, cfg.m2, cfg.trap_length, cfg.gap, cfg.cft_delay, cfg.holdoff};
  endfunction

  logic [LENGTHS_W-1:0] lengths_now;
  logic [LENGTHS_W-1:0] lengths_q;
  logic quiescent_q;
  logic started_q;
  logic [CHANNEL_W-1:0] channel_q;
  logic [SEQ_W-1:0] seq_q;
  logic sample;
  logic restart;
  logic [SEQ_W-1:0] seq_expected;

  // Heff and pick offset fields change only while no hit is open or leaving.
  // dv/formal/equiv assumes this and the rotation below, so they are checked here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      quiescent_q <= 1'b1;
    end else begin
      started_q <= 1'b1;
      quiescent_q <= (leave_q == '0) && !hitdet_shaper_pick_start && (
          (state_q == BLOCK_DISABLED) || (state_q == BLOCK_UNLOCKED) || (state_q == BLOCK_DRAIN));
    end
  end

  assign lengths_now = lengths(ctrl_lane_cfg);

  always_ff @(posedge clk) begin
    lengths_q <= lengths_now;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !started_q || (lengths_now == lengths_q) || quiescent_q);

  // Samples at s15 keep the tag rotation, and a marker restarts it. A clear
  // can also drop an instant in progress and start a fresh one, which is
  // allowed only in drain or unlocked with no hit leaving, where the lane
  // meets a clear.
  assign sample = mwd_lane_token_s15.kind == TOKEN_SAMPLE;
  assign seq_expected = (channel_q == '0) ? seq_q + 1'b1 : seq_q;
  assign restart = sample && (mwd_lane_token_s15.channel == '0) &&
      (mwd_lane_token_s15.age == '0) && (mwd_lane_token_s15.seq == seq_q + 1'b1) &&
      (leave_q == '0) && ((state_q == BLOCK_DRAIN) || (state_q == BLOCK_UNLOCKED));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_q <= '0;
      seq_q <= '0;
    end else if (sample) begin
      channel_q <= mwd_lane_token_s15.channel + 1'b1;
      seq_q <= mwd_lane_token_s15.seq;
    end else if (mwd_lane_token_s15.kind != TOKEN_NONE) begin
      channel_q <= '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !sample || restart ||
      ((mwd_lane_token_s15.channel == channel_q) && (mwd_lane_token_s15.seq == seq_expected)));

endmodule

bind kgl_hitdet kgl_hitdet_input_chk u_kgl_hitdet_input_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctrl_lane_cfg           (ctrl_lane_cfg),
    .mwd_lane_token_s15      (mwd_lane_token_s15),
    .state_q                 (state_q),
    .leave_q                 (leave_q),
    .hitdet_shaper_pick_start(hitdet_shaper_pick_start)
);
