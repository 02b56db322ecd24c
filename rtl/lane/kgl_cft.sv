// Constant-fraction timing and the walk table.
// C = 256*y[n-d] - K*y[n] is formed for every sample, and every sample also
// passes a six-stage restoring divider for the fraction C[n]/(C[n]-C[n-1]),
// so the search needs no control of its own. From the hit instant a to
// a + d + 3 the search keeps, per channel, the first crossing with its
// fraction and timestamp, and whether y reached the channel threshold.
module kgl_cft
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
#(
    parameter  int unsigned SAMPLE_WIDTH = 14,
    localparam int unsigned HW           = SAMPLE_WIDTH + 4
) (
    input logic clk,
    input logic rst_n,

    input kgl_lane_cfg_t ctrl_lane_cfg,

    // Filter output, the delayed word and the channel trigger
    input kgl_lane_token_t mwd_lane_token_s15,
    input logic signed [HW-1:0] mwd_lane_y_s15,
    input logic [CHANNELS-1:0][HW-1:0] mwd_cft_y_delayed_s17,
    input logic shaper_lane_over_s16,

    // Timestamps by instant number
    output logic [TS_RING_W-1:0] cft_ingress_ts_seq,
    input kgl_count_t ingress_cft_ts,

    // Search window from the block state machine
    input logic hitdet_cft_search_start,
    input logic [SEQ_W-1:0] hitdet_cft_search_seq,
    input logic hitdet_cft_search_stop,

    // Search results of the open hit
    output logic [CHANNELS-1:0] cft_record_found,
    output logic [CHANNELS-1:0] cft_record_over,
    output logic [CHANNELS-1:0][FRACTION_W-1:0] cft_record_fraction,
    output kgl_count_t [CHANNELS-1:0] cft_record_ts,

    // Walk table
    input logic [4:0] record_cft_walk_index,
    output logic [WALK_W-1:0] cft_record_walk,
    input logic ctrl_lane_walk_write,
    input logic [4:0] ctrl_lane_walk_index,
    input logic [WALK_W-1:0] ctrl_lane_walk_data,
    output logic [WALK_W-1:0] lane_ctrl_walk_data
);

  localparam int unsigned KY_W = HW + 9;
  localparam int unsigned C_W = HW + 10;
  localparam int unsigned DIV_W = C_W + 2;
  localparam int unsigned SEARCH_STAGE = 25;
  localparam int unsigned FIRST_DIV = 19;

  kgl_lane_token_t token_q[SEARCH_STAGE:16];
  logic [SEARCH_STAGE:17] over_q;
  logic signed [HW-1:0] y_s16;
  logic [CFT_FRACTION_W-1:0] fraction_s16;
  logic signed [KY_W-1:0] y_wide_s16;
  logic signed [KY_W-1:0] fraction_wide_s16;
  logic signed [KY_W-1:0] ky_s17;
  logic signed [HW-1:0] y_delayed_s17;
  logic signed [C_W-1:0] c_s18;
  logic signed [C_W-1:0] c_q[CHANNELS];
  logic signed [C_W-1:0] c_before_s18;
  logic [SEARCH_STAGE:FIRST_DIV] cross_q;
  logic [SEARCH_STAGE:FIRST_DIV][DIV_W-1:0] remainder_q;
  logic [SEARCH_STAGE:FIRST_DIV][DIV_W-1:0] divisor_q;
  logic [2*DIV_W-1:0] divider_last_unused;
  logic [SEARCH_STAGE:FIRST_DIV][FRACTION_W-1:0] quotient_q;

  logic search_active_q;
  logic [SEQ_W-1:0] search_seq_q;
  logic [SEQ_W-1:0] search_distance;
  logic [SEQ_W-1:0] search_last;
  logic in_window;
  logic [CHANNELS-1:0] found_q;
  logic [CHANNELS-1:0] over_found_q;
  logic [CHANNELS-1:0][FRACTION_W-1:0] fraction_q;
  kgl_count_t [CHANNELS-1:0] ts_q;

  logic [WALK_W-1:0] walk_q[WALK_ENTRIES];
  kgl_lane_cfg_t cfg_unused;
  logic [WALK_W-1:0] walk_read_q;

  // Token pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 16; stage <= int'(SEARCH_STAGE); stage++) begin
        token_q[stage] <= '0;
      end
    end else begin
      token_q[16] <= mwd_lane_token_s15;
      for (int stage = 17; stage <= int'(SEARCH_STAGE); stage++) begin
        token_q[stage] <= token_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    over_q[17] <= shaper_lane_over_s16;
    for (int stage = 18; stage <= int'(SEARCH_STAGE); stage++) begin
      over_q[stage] <= over_q[stage-1];
    end
  end

  // s16 K*y, s17 C. K is registered one stage ahead, so the multiply starts
  // from a flop. Only the sample in the cycle after an apply still sees the
  // old K, and it belongs to a drain instant whose C is never used.
  always_ff @(posedge clk) begin
    y_s16 <= mwd_lane_y_s15;
    fraction_s16 <= ctrl_lane_cfg.cft_fraction;
    ky_s17 <= y_wide_s16 * fraction_wide_s16;
  end

  assign y_wide_s16 = {{(KY_W - HW) {y_s16[HW-1]}}, y_s16};
  assign fraction_wide_s16 = {{(KY_W - CFT_FRACTION_W) {1'b0}}, fraction_s16};

  assign y_delayed_s17 = mwd_cft_y_delayed_s17[token_q[17].channel];

  always_ff @(posedge clk) begin
    c_s18 <= {{(C_W - HW - 8) {y_delayed_s17[HW-1]}}, y_delayed_s17, 8'd0} -
        {{(C_W - KY_W) {ky_s17[KY_W-1]}}, ky_s17};
  end

  // s18 previous C, crossing and divider operands
  assign c_before_s18 = (token_q[18].age == '0) ? '0 : c_q[token_q[18].channel];

  always_ff @(posedge clk) begin
    if (token_q[18].kind == TOKEN_SAMPLE) begin
      c_q[token_q[18].channel] <= c_s18;
    end
  end

  // s19 to s24 one quotient bit per stage. Samples without a crossing go
  // through as well and their quotient is never used.
  always_ff @(posedge clk) begin
    cross_q[FIRST_DIV] <= c_before_s18[C_W-1] && !c_s18[C_W-1];
    remainder_q[FIRST_DIV] <= {{(DIV_W - C_W) {c_s18[C_W-1]}}, c_s18};
    divisor_q[FIRST_DIV] <= {{(DIV_W - C_W) {c_s18[C_W-1]}}, c_s18} -
        {{(DIV_W - C_W) {c_before_s18[C_W-1]}}, c_before_s18};
    quotient_q[FIRST_DIV] <= '0;
    for (int stage = FIRST_DIV; stage < int'(SEARCH_STAGE); stage++) begin
      logic [DIV_W-1:0] shifted;
      logic [  DIV_W:0] trial;
      shifted = remainder_q[stage] << 1;
      trial   = {1'b0, shifted} - {1'b0, divisor_q[stage]};
      cross_q[stage+1] <= cross_q[stage];
      quotient_q[stage+1] <= {quotient_q[stage][FRACTION_W-2:0], !trial[DIV_W]};
      remainder_q[stage+1] <= trial[DIV_W] ? shifted : trial[DIV_W-1:0];
      divisor_q[stage+1] <= divisor_q[stage];
    end
  end

  assign divider_last_unused = {remainder_q[SEARCH_STAGE], divisor_q[SEARCH_STAGE]};

  // s25 search
  assign cft_ingress_ts_seq = token_q[SEARCH_STAGE].seq[TS_RING_W-1:0];
  assign search_distance = token_q[SEARCH_STAGE].seq - search_seq_q;
  assign search_last = SEQ_W'(delay_clamp(ctrl_lane_cfg.cft_delay)) + SEQ_W'(SEARCH_EXTRA);
  assign in_window = search_active_q && (token_q[SEARCH_STAGE].kind == TOKEN_SAMPLE) &&
      (search_distance <= search_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_active_q <= 1'b0;
      found_q <= '0;
      over_found_q <= '0;
    end else if (hitdet_cft_search_start) begin
      search_active_q <= 1'b1;
      found_q <= '0;
      over_found_q <= '0;
    end else if (hitdet_cft_search_stop) begin
      search_active_q <= 1'b0;
    end else if (in_window) begin
      if (cross_q[SEARCH_STAGE]) begin
        found_q[token_q[SEARCH_STAGE].channel] <= 1'b1;
      end
      if (over_q[SEARCH_STAGE]) begin
        over_found_q[token_q[SEARCH_STAGE].channel] <= 1'b1;
      end
      if ((search_distance == search_last) && (token_q[SEARCH_STAGE].channel == 2'd3)) begin
        search_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hitdet_cft_search_start) begin
      search_seq_q <= hitdet_cft_search_seq;
    end
    if (in_window && cross_q[SEARCH_STAGE] && !found_q[token_q[SEARCH_STAGE].channel]) begin
      fraction_q[token_q[SEARCH_STAGE].channel] <= quotient_q[SEARCH_STAGE];
      ts_q[token_q[SEARCH_STAGE].channel] <= ingress_cft_ts;
    end
  end

  assign cft_record_found = found_q;
  assign cft_record_over = over_found_q;
  assign cft_record_fraction = fraction_q;
  assign cft_record_ts = ts_q;

  // Only K and d are read here
  assign cfg_unused = ctrl_lane_cfg;

  // Walk table, written by software and never reset
  always_ff @(posedge clk) begin
    if (ctrl_lane_walk_write) begin
      walk_q[ctrl_lane_walk_index] <= ctrl_lane_walk_data;
    end
    walk_read_q <= walk_q[ctrl_lane_walk_index];
  end

  assign cft_record_walk = walk_q[record_cft_walk_index];
  assign lane_ctrl_walk_data = walk_read_q;

endmodule
