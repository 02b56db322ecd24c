// Leading-edge detector of the block.
// Each channel's first deconvolution step D = x[n] - x[n-1] plus the rounded
// x[n-1] * INV_TAU1 / 2^16 is formed from the x and 1/tau registers of the MWD.
// The steps of the four channels and of two instants are summed into A, and an
// arrival is the instant at which A reaches ARRIVAL_THRESH from below. The
// flag then rides along with channel 3 of its instant to the block stage.
module kgl_arrival
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
#(
    parameter  int unsigned SAMPLE_WIDTH = 14,
    localparam int unsigned X_W          = SAMPLE_WIDTH + 3
) (
    input logic clk,
    input logic rst_n,

    // Threshold of the instant's own configuration
    input kgl_lane_cfg_t ctrl_lane_cfg,
    input kgl_lane_cfg_t lane_cfg_hold,
    input logic lane_epoch,

    // x from the ingress, and the MWD's copies one stage later
    input kgl_lane_token_t ingress_mwd_token_s5,
    input logic signed [X_W-1:0] ingress_mwd_x_s5,
    input logic signed [X_W-1:0] mwd_arrival_x_s6,
    input logic [INV_TAU_W-1:0] mwd_arrival_inv_tau1_s6,

    // Arrival of the instant whose channel 3 is at stage 17
    output logic arrival_hitdet_arrival_s17
);

  localparam int unsigned D_W = X_W + 1;
  localparam int unsigned PART_W = X_W + 9;
  localparam int unsigned PRODUCT_W = X_W + 18;
  localparam int unsigned TAU_SHIFT = 16;
  localparam int unsigned TAU_W = X_W;
  localparam int unsigned STEP_W = X_W + 2;
  localparam int unsigned SUM_W = X_W + 4;
  localparam int unsigned EDGE_W = X_W + 5;
  localparam int unsigned CMP_W = ((EDGE_W > THRESHOLD_W) ? EDGE_W : THRESHOLD_W) + 1;
  localparam int unsigned FIRST_STAGE = 6;
  localparam int unsigned DECIDE_STAGE = 12;
  localparam int unsigned LAST_STAGE = 17;
  localparam logic [PRODUCT_W-1:0] ROUND = PRODUCT_W'(1) << (TAU_SHIFT - 1);

  typedef struct packed {
    logic sample;
    logic [CHANNEL_W-1:0] channel;
    logic fresh;
    logic epoch;
  } step_token_t;

  step_token_t token_q[DECIDE_STAGE-1:FIRST_STAGE];
  step_token_t token_s5;
  logic last_s10;
  logic last_s11;

  // Per-channel x[n-1]
  logic signed [X_W-1:0] previous_q[CHANNELS];
  logic signed [X_W-1:0] previous_s6;

  // Step of one channel
  logic signed [PART_W-1:0] previous_wide_s6;
  logic signed [PART_W-1:0] tau_low_s6;
  logic signed [PART_W-1:0] tau_high_s6;
  logic signed [D_W-1:0] diff_s7;
  logic signed [PART_W-1:0] part_low_s7;
  logic signed [PART_W-1:0] part_high_s7;
  logic signed [PRODUCT_W-1:0] product_s7;
  logic [TAU_SHIFT-1:0] product_low_unused;
  logic [PRODUCT_W-TAU_SHIFT-TAU_W-1:0] product_top_unused;
  logic signed [D_W-1:0] diff_s8;
  logic signed [TAU_W-1:0] tau_s8;
  logic signed [STEP_W-1:0] step_s9;

  // Block sums and the threshold compare
  logic signed [SUM_W-1:0] block_step_q;
  logic signed [SUM_W-1:0] block_step_before_q;
  logic signed [EDGE_W-1:0] edge_s11;
  logic [THRESHOLD_W-1:0] threshold_s11;
  logic fresh_s11;
  logic signed [CMP_W-1:0] edge_wide_s11;
  logic signed [CMP_W-1:0] threshold_wide_s11;
  logic above_s11;
  logic above_q;
  logic [LAST_STAGE:DECIDE_STAGE] arrival_q;

  kgl_lane_cfg_t cfg_unused;
  kgl_lane_token_t token_unused;

  // Token pipeline
  assign token_s5 = '{
          sample : ingress_mwd_token_s5.kind == TOKEN_SAMPLE,
          channel: ingress_mwd_token_s5.channel,
          fresh: ingress_mwd_token_s5.age == '0,
          epoch: ingress_mwd_token_s5.epoch
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = FIRST_STAGE; stage < int'(DECIDE_STAGE); stage++) begin
        token_q[stage] <= '0;
      end
    end else begin
      token_q[FIRST_STAGE] <= token_s5;
      for (int stage = FIRST_STAGE + 1; stage < int'(DECIDE_STAGE); stage++) begin
        token_q[stage] <= token_q[stage-1];
      end
    end
  end

  assign last_s10 = token_q[10].sample && (token_q[10].channel == 2'd3);
  assign last_s11 = token_q[11].sample && (token_q[11].channel == 2'd3);

  // s5 x[n-1] of the channel, zero on the first instant after a clear
  always_ff @(posedge clk) begin
    previous_s6 <= token_s5.fresh ? '0 : previous_q[token_s5.channel];
    if (token_s5.sample) begin
      previous_q[token_s5.channel] <= ingress_mwd_x_s5;
    end
  end

  // s6 difference and the two 1/tau partial products
  assign previous_wide_s6 = {{(PART_W - X_W) {previous_s6[X_W-1]}}, previous_s6};
  assign tau_low_s6 = {{(PART_W - 8) {1'b0}}, mwd_arrival_inv_tau1_s6[7:0]};
  assign tau_high_s6 = {
    {(PART_W - (INV_TAU_W - 8)) {1'b0}}, mwd_arrival_inv_tau1_s6[INV_TAU_W-1:8]
  };

  always_ff @(posedge clk) begin
    diff_s7 <= {mwd_arrival_x_s6[X_W-1], mwd_arrival_x_s6} - {previous_s6[X_W-1], previous_s6};
    part_low_s7 <= previous_wide_s6 * tau_low_s6;
    part_high_s7 <= previous_wide_s6 * tau_high_s6;
  end

  // s7 rounded product
  assign product_s7 = {{(PRODUCT_W - PART_W - 8) {part_high_s7[PART_W-1]}}, part_high_s7, 8'd0} +
      {{(PRODUCT_W - PART_W) {part_low_s7[PART_W-1]}}, part_low_s7} + ROUND;
  // |x[n-1] * INV_TAU1| stays below 2^16 |x[n-1]|, so the rounded quotient
  // fits the width of x and the top bits are sign copies
  assign product_low_unused = product_s7[TAU_SHIFT-1:0];
  assign product_top_unused = product_s7[PRODUCT_W-1:TAU_SHIFT+TAU_W];

  always_ff @(posedge clk) begin
    diff_s8 <= diff_s7;
    tau_s8  <= product_s7[TAU_SHIFT+:TAU_W];
  end

  // s8 step of the channel
  always_ff @(posedge clk) begin
    step_s9 <= {{(STEP_W - D_W) {diff_s8[D_W-1]}}, diff_s8} +
        {{(STEP_W - TAU_W) {tau_s8[TAU_W-1]}}, tau_s8};
  end

  // s9 sum over the four channels, complete when channel 3 is at s10
  always_ff @(posedge clk) begin
    if (token_q[9].sample) begin
      if (token_q[9].channel == '0) begin
        block_step_q <= {{(SUM_W - STEP_W) {step_s9[STEP_W-1]}}, step_s9};
      end else begin
        block_step_q <= block_step_q + {{(SUM_W - STEP_W) {step_s9[STEP_W-1]}}, step_s9};
      end
    end
  end

  // s10 sum over two instants, and the threshold of the instant's epoch
  always_ff @(posedge clk) begin
    if (last_s10) begin
      edge_s11 <= {block_step_q[SUM_W-1], block_step_q} +
          (token_q[10].fresh ? '0 : {block_step_before_q[SUM_W-1], block_step_before_q});
      block_step_before_q <= block_step_q;
      threshold_s11 <= (token_q[10].epoch == lane_epoch) ? ctrl_lane_cfg.arrival_threshold :
          lane_cfg_hold.arrival_threshold;
      fresh_s11 <= token_q[10].fresh;
    end
  end

  // s11 compare, the threshold unsigned and A signed. Before the clear A reads
  // as 0, so the first instant after it crosses only a threshold above 0.
  assign edge_wide_s11 = {{(CMP_W - EDGE_W) {edge_s11[EDGE_W-1]}}, edge_s11};
  assign threshold_wide_s11 = {{(CMP_W - THRESHOLD_W) {1'b0}}, threshold_s11};
  assign above_s11 = edge_wide_s11 >= threshold_wide_s11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q   <= 1'b0;
      arrival_q <= '0;
    end else begin
      if (last_s11) begin
        above_q <= above_s11;
      end
      arrival_q[DECIDE_STAGE] <= last_s11 && above_s11 &&
          (fresh_s11 ? (threshold_s11 != '0) : !above_q);
      for (int stage = DECIDE_STAGE + 1; stage <= int'(LAST_STAGE); stage++) begin
        arrival_q[stage] <= arrival_q[stage-1];
      end
    end
  end

  assign arrival_hitdet_arrival_s17 = arrival_q[LAST_STAGE];

  // Only the arrival threshold is read here
  assign cfg_unused = ctrl_lane_cfg ^ lane_cfg_hold;
  assign token_unused = ingress_mwd_token_s5;

endmodule
