// First and second moving-window deconvolution, and the lane history RAM.
// Each stage keeps its running sum in a four-entry register file and takes
// the sample m instants back from the history RAM, one word per instant
// holding all four channels. The RAM also serves y[n-L] to the trapezoid and
// y[n-d] to the CFT, so this module owns its fixed slot schedule: reads of x,
// y1, y[n-L] and y[n-d] and writes of x, y1 and y each in their own cycle of
// the four. A read further back than the last clear is not issued and
// returns zero.
module kgl_mwd
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
#(
    parameter  int unsigned SAMPLE_WIDTH = 14,
    localparam int unsigned X_W          = SAMPLE_WIDTH + 3,
    localparam int unsigned HW           = SAMPLE_WIDTH + 4
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input kgl_lane_cfg_t ctrl_lane_cfg,
    input kgl_lane_cfg_t lane_cfg_hold,
    input logic lane_epoch,

    // Samples from the ingress
    input kgl_lane_token_t ingress_mwd_token_s4,
    input kgl_lane_token_t ingress_mwd_token_s5,
    input logic signed [X_W-1:0] ingress_mwd_x_s5,

    // Filter output and history words for the later stages
    output kgl_lane_token_t mwd_lane_token_s15,
    output logic mwd_hitdet_marker_s14,
    output logic signed [HW-1:0] mwd_lane_y_s15,
    output logic [CHANNELS-1:0][HW-1:0] mwd_shaper_y_old_s16,
    output logic [CHANNELS-1:0][HW-1:0] mwd_cft_y_delayed_s17,

    // x and 1/tau for the arrival detector
    output logic signed [X_W-1:0] mwd_arrival_x_s6,
    output logic [INV_TAU_W-1:0] mwd_arrival_inv_tau1_s6
);

  localparam int unsigned WORD_W = CHANNELS * HW;
  localparam int unsigned S1_W = SAMPLE_WIDTH + 8;
  localparam int unsigned S2_W = HW + 5;
  localparam int unsigned D_W = HW + 1;
  localparam int unsigned PART1_W = S1_W + 9;
  localparam int unsigned PART2_W = S2_W + 9;
  localparam int unsigned PRODUCT1_W = S1_W + 18;
  localparam int unsigned PRODUCT2_W = S2_W + 18;
  localparam int unsigned Q1_W = PRODUCT1_W - 16;
  localparam int unsigned Q2_W = PRODUCT2_W - 16;
  localparam int unsigned RAW_W = Q2_W + 2;
  localparam int unsigned TAU_SHIFT = 16;

  // Read streams in priority order, youngest stage first
  localparam int unsigned READ_X = 0;
  localparam int unsigned READ_Y1 = 1;
  localparam int unsigned READ_Y_OLD = 2;
  localparam int unsigned READ_Y_DELAYED = 3;
  localparam int unsigned READS = 4;

  localparam logic [PRODUCT1_W-1:0] ROUND1 = PRODUCT1_W'(1) << (TAU_SHIFT - 1);
  localparam logic [PRODUCT2_W-1:0] ROUND2 = PRODUCT2_W'(1) << (TAU_SHIFT - 1);

  // The value fits when every bit above the result equals its sign
  function automatic logic signed [HW-1:0] saturate(input logic signed [RAW_W-1:0] value);
    logic [RAW_W-HW:0] top;
    top = value[RAW_W-1:HW-1];
    if (!value[RAW_W-1] && (top != '0)) begin
      return {1'b0, {(HW - 1) {1'b1}}};
    end
    if (value[RAW_W-1] && (top != '1)) begin
      return {1'b1, {(HW - 1) {1'b0}}};
    end
    return value[HW-1:0];
  endfunction

  // Token pipeline
  kgl_lane_token_t token_q[15:6];
  kgl_lane_token_t token_s5;

  // History RAM
  logic ram_wr_en;
  logic [HIST_ADDR_W-1:0] ram_wr_addr;
  logic [WORD_W-1:0] ram_wr_data;
  logic ram_rd_en;
  logic [HIST_ADDR_W-1:0] ram_rd_addr;
  logic [WORD_W-1:0] ram_rd_data;

  logic [READS-1:0] read_request;
  logic [READS-1:0] read_zero;
  logic [READS-1:0][HIST_ADDR_W-1:0] read_addr;
  logic [READS-1:0] read_grant;
  logic [READS-1:0] read_pending_q;
  logic [READS-1:0] read_grant_q;
  logic [READS-1:0][WORD_W-1:0] scatter_q;

  logic [2:0] write_request;
  logic [2:0][HIST_ADDR_W-1:0] write_addr;
  logic [2:0][WORD_W-1:0] write_data;

  logic [CHANNELS-2:0][HW-1:0] x_gather_q;
  logic [CHANNELS-2:0][HW-1:0] y1_gather_q;
  logic [CHANNELS-2:0][HW-1:0] y_gather_q;

  logic [INV_TAU_W-1:0] inv_tau1_s6;
  logic [INV_TAU_W-1:0] inv_tau2_s11;
  logic double_s14;
  kgl_lane_cfg_t cfg_unused;
  logic [2:0] token_flags_unused;
  logic [WINDOW_W-1:0] m1_s4;
  logic [WINDOW_W-1:0] m2_s9;
  logic [WINDOW_W-1:0] length_s14;
  logic [CFT_DELAY_W-1:0] delay_s15;

  // First stage
  logic signed [X_W-1:0] x_s6;
  logic signed [HW-1:0] x_old_s6;
  logic signed [S1_W-1:0] sum1_s6;
  logic signed [S1_W-1:0] sum1_q[CHANNELS];
  logic signed [PART1_W-1:0] sum1_wide_s6;
  logic signed [PART1_W-1:0] tau1_low_s6;
  logic signed [PART1_W-1:0] tau1_high_s6;
  logic signed [D_W-1:0] diff1_s7;
  logic signed [S1_W-1:0] sum1_s7;
  logic signed [PART1_W-1:0] part1_low_s7;
  logic signed [PART1_W-1:0] part1_high_s7;
  logic signed [PRODUCT1_W-1:0] product1_s7;
  logic signed [D_W-1:0] diff1_s8;
  logic signed [Q1_W-1:0] tau1_s8;
  logic signed [RAW_W-1:0] y1_raw_s9;
  logic signed [HW-1:0] y1_q[14:10];

  // Second stage
  logic signed [HW-1:0] y1_old_s11;
  logic signed [S2_W-1:0] sum2_s11;
  logic signed [S2_W-1:0] sum2_q[CHANNELS];
  logic signed [PART2_W-1:0] sum2_wide_s11;
  logic signed [PART2_W-1:0] tau2_low_s11;
  logic signed [PART2_W-1:0] tau2_high_s11;
  logic signed [D_W-1:0] diff2_s12;
  logic signed [S2_W-1:0] sum2_s12;
  logic signed [PART2_W-1:0] part2_low_s12;
  logic signed [PART2_W-1:0] part2_high_s12;
  logic signed [PRODUCT2_W-1:0] product2_s12;
  logic signed [D_W-1:0] diff2_s13;
  logic signed [Q2_W-1:0] tau2_s13;
  logic signed [RAW_W-1:0] y2_raw_s14;
  logic signed [HW-1:0] y_s15;

  logic [PRODUCT1_W-Q1_W-1:0] product1_low_unused;
  logic [PRODUCT2_W-Q2_W-1:0] product2_low_unused;

  // Token pipeline
  assign token_s5 = ingress_mwd_token_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 6; stage <= 15; stage++) begin
        token_q[stage] <= '0;
      end
    end else begin
      token_q[6] <= token_s5;
      for (int stage = 7; stage <= 15; stage++) begin
        token_q[stage] <= token_q[stage-1];
      end
    end
  end

  // Fields of the configuration each instant started in
  assign m1_s4 = window_clamp(
      (ingress_mwd_token_s4.epoch == lane_epoch) ? ctrl_lane_cfg.m1 : lane_cfg_hold.m1
  );
  assign m2_s9 = window_clamp(
      (token_q[9].epoch == lane_epoch) ? ctrl_lane_cfg.m2 : lane_cfg_hold.m2
  );
  assign double_s14 = (token_q[14].epoch == lane_epoch) ?
      ctrl_lane_cfg.double_mwd : lane_cfg_hold.double_mwd;

  // The 1/tau of a channel is picked one stage ahead, so that the multiplies
  // start from a flop and not from the configuration port. The pick is the
  // same one stage later, because the epoch and the held copy change only at
  // the apply and the active configuration in the cycle after it.
  always_ff @(posedge clk) begin
    inv_tau1_s6 <= (token_s5.epoch == lane_epoch) ?
        ctrl_lane_cfg.channel[token_s5.channel].inv_tau1 :
        lane_cfg_hold.channel[token_s5.channel].inv_tau1;
    inv_tau2_s11 <= (token_q[10].epoch == lane_epoch) ?
        ctrl_lane_cfg.channel[token_q[10].channel].inv_tau2 :
        lane_cfg_hold.channel[token_q[10].channel].inv_tau2;
  end

  // Trapezoid and CFT values of instants before an apply are never used
  assign length_s14 = window_clamp(ctrl_lane_cfg.trap_length);
  assign delay_s15  = delay_clamp(ctrl_lane_cfg.cft_delay);

  // Read requests, one word per instant on channel 0
  always_comb begin
    read_request[READ_X] = (ingress_mwd_token_s4.kind == TOKEN_SAMPLE) &&
        (ingress_mwd_token_s4.channel == '0);
    read_zero[READ_X] = AGE_W'(m1_s4) > ingress_mwd_token_s4.age;
    read_addr[READ_X] = {REGION_X, ingress_mwd_token_s4.seq[OFFSET_W-1:0] - m1_s4[OFFSET_W-1:0]};

    read_request[READ_Y1] = (token_q[9].kind == TOKEN_SAMPLE) && (token_q[9].channel == '0);
    read_zero[READ_Y1] = AGE_W'(m2_s9) > token_q[9].age;
    read_addr[READ_Y1] = {REGION_Y1, token_q[9].seq[OFFSET_W-1:0] - m2_s9[OFFSET_W-1:0]};

    read_request[READ_Y_OLD] = (token_q[14].kind == TOKEN_SAMPLE) && (token_q[14].channel == '0);
    read_zero[READ_Y_OLD] = AGE_W'(length_s14) > token_q[14].age;
    read_addr[READ_Y_OLD] = {REGION_Y, token_q[14].seq[OFFSET_W-1:0] - length_s14[OFFSET_W-1:0]};

    read_request[READ_Y_DELAYED] = (token_q[15].kind == TOKEN_SAMPLE) && (token_q[15].channel == '0);
    read_zero[READ_Y_DELAYED] = AGE_W'(delay_s15) > token_q[15].age;
    read_addr[READ_Y_DELAYED] = {REGION_Y, token_q[15].seq[OFFSET_W-1:0] - OFFSET_W'(delay_s15)};
  end

  // Requests only meet after a relock shifts the phase, and then the older
  // one belongs to instants before the clear, so the youngest stage wins.
  always_comb begin
    read_grant  = '0;
    ram_rd_en   = 1'b0;
    ram_rd_addr = '0;
    for (int stream = 0; stream < int'(READS); stream++) begin
      if (!ram_rd_en && read_request[stream] && !read_zero[stream]) begin
        read_grant[stream] = 1'b1;
        ram_rd_en = 1'b1;
        ram_rd_addr = read_addr[stream];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= '0;
      read_grant_q   <= '0;
    end else begin
      read_pending_q <= read_request;
      read_grant_q   <= read_grant;
    end
  end

  // Scatter registers hold a word for the four channels of one instant
  always_ff @(posedge clk) begin
    for (int stream = 0; stream < int'(READS); stream++) begin
      if (read_pending_q[stream]) begin
        scatter_q[stream] <= read_grant_q[stream] ? ram_rd_data : '0;
      end
    end
  end

  // Gathered writes on channel 3
  always_ff @(posedge clk) begin
    if ((token_s5.kind == TOKEN_SAMPLE) && (token_s5.channel != 2'd3)) begin
      x_gather_q[token_s5.channel] <= {{(HW - X_W) {ingress_mwd_x_s5[X_W-1]}}, ingress_mwd_x_s5};
    end
    if ((token_q[10].kind == TOKEN_SAMPLE) && (token_q[10].channel != 2'd3)) begin
      y1_gather_q[token_q[10].channel] <= y1_q[10];
    end
    if ((token_q[15].kind == TOKEN_SAMPLE) && (token_q[15].channel != 2'd3)) begin
      y_gather_q[token_q[15].channel] <= y_s15;
    end
  end

  always_comb begin
    write_request[0] = (token_s5.kind == TOKEN_SAMPLE) && (token_s5.channel == 2'd3);
    write_addr[0] = {REGION_X, token_s5.seq[OFFSET_W-1:0]};
    write_data[0] = {{(HW - X_W) {ingress_mwd_x_s5[X_W-1]}}, ingress_mwd_x_s5, x_gather_q};
    write_request[1] = (token_q[10].kind == TOKEN_SAMPLE) && (token_q[10].channel == 2'd3);
    write_addr[1] = {REGION_Y1, token_q[10].seq[OFFSET_W-1:0]};
    write_data[1] = {y1_q[10], y1_gather_q};
    write_request[2] = (token_q[15].kind == TOKEN_SAMPLE) && (token_q[15].channel == 2'd3);
    write_addr[2] = {REGION_Y, token_q[15].seq[OFFSET_W-1:0]};
    write_data[2] = {y_s15, y_gather_q};
  end

  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = '0;
    ram_wr_data = '0;
    for (int stream = 0; stream < 3; stream++) begin
      if (!ram_wr_en && write_request[stream]) begin
        ram_wr_en   = 1'b1;
        ram_wr_addr = write_addr[stream];
        ram_wr_data = write_data[stream];
      end
    end
  end

  kgl_ram_1r1w #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(WORD_W)
  ) u_history (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // s6 first difference, running sum and 1/tau partial products
  always_ff @(posedge clk) begin
    x_s6 <= ingress_mwd_x_s5;
  end

  assign x_old_s6 = scatter_q[READ_X][token_q[6].channel*HW+:HW];
  assign sum1_s6 = (token_q[6].age == '0) ? '0 : sum1_q[token_q[6].channel];

  assign sum1_wide_s6 = {{(PART1_W - S1_W) {sum1_s6[S1_W-1]}}, sum1_s6};
  assign tau1_low_s6 = {{(PART1_W - 8) {1'b0}}, inv_tau1_s6[7:0]};
  assign tau1_high_s6 = {{(PART1_W - (INV_TAU_W - 8)) {1'b0}}, inv_tau1_s6[INV_TAU_W-1:8]};

  always_ff @(posedge clk) begin
    diff1_s7 <= {{(D_W - X_W) {x_s6[X_W-1]}}, x_s6} - {{(D_W - HW) {x_old_s6[HW-1]}}, x_old_s6};
    sum1_s7 <= sum1_s6;
    part1_low_s7 <= sum1_wide_s6 * tau1_low_s6;
    part1_high_s7 <= sum1_wide_s6 * tau1_high_s6;
  end

  // s7 product, running sum update
  assign product1_s7 = {{(PRODUCT1_W - PART1_W - 8) {part1_high_s7[PART1_W-1]}}, part1_high_s7, 8'd0} +
      {{(PRODUCT1_W - PART1_W) {part1_low_s7[PART1_W-1]}}, part1_low_s7} + ROUND1;
  assign product1_low_unused = product1_s7[TAU_SHIFT-1:0];

  always_ff @(posedge clk) begin
    if (token_q[7].kind == TOKEN_SAMPLE) begin
      sum1_q[token_q[7].channel] <= sum1_s7 + {{(S1_W - D_W) {diff1_s7[D_W-1]}}, diff1_s7};
    end
  end

  always_ff @(posedge clk) begin
    diff1_s8 <= diff1_s7;
    tau1_s8  <= product1_s7[PRODUCT1_W-1:TAU_SHIFT];
  end

  // s8 sum, s9 saturation
  always_ff @(posedge clk) begin
    y1_raw_s9 <= {{(RAW_W - D_W) {diff1_s8[D_W-1]}}, diff1_s8} +
        {{(RAW_W - Q1_W) {tau1_s8[Q1_W-1]}}, tau1_s8};
    y1_q[10] <= saturate(y1_raw_s9);
    for (int stage = 11; stage <= 14; stage++) begin
      y1_q[stage] <= y1_q[stage-1];
    end
  end

  // s11 second difference, running sum and partial products
  assign y1_old_s11 = scatter_q[READ_Y1][token_q[11].channel*HW+:HW];
  assign sum2_s11 = (token_q[11].age == '0) ? '0 : sum2_q[token_q[11].channel];

  assign sum2_wide_s11 = {{(PART2_W - S2_W) {sum2_s11[S2_W-1]}}, sum2_s11};
  assign tau2_low_s11 = {{(PART2_W - 8) {1'b0}}, inv_tau2_s11[7:0]};
  assign tau2_high_s11 = {{(PART2_W - (INV_TAU_W - 8)) {1'b0}}, inv_tau2_s11[INV_TAU_W-1:8]};

  always_ff @(posedge clk) begin
    diff2_s12 <= {y1_q[11][HW-1], y1_q[11]} - {y1_old_s11[HW-1], y1_old_s11};
    sum2_s12 <= sum2_s11;
    part2_low_s12 <= sum2_wide_s11 * tau2_low_s11;
    part2_high_s12 <= sum2_wide_s11 * tau2_high_s11;
  end

  // s12 product, running sum update
  assign product2_s12 = {{(PRODUCT2_W - PART2_W - 8) {part2_high_s12[PART2_W-1]}}, part2_high_s12, 8'd0} +
      {{(PRODUCT2_W - PART2_W) {part2_low_s12[PART2_W-1]}}, part2_low_s12} + ROUND2;
  assign product2_low_unused = product2_s12[TAU_SHIFT-1:0];

  always_ff @(posedge clk) begin
    if (token_q[12].kind == TOKEN_SAMPLE) begin
      sum2_q[token_q[12].channel] <= sum2_s12 + {{(S2_W - D_W) {diff2_s12[D_W-1]}}, diff2_s12};
    end
  end

  always_ff @(posedge clk) begin
    diff2_s13 <= diff2_s12;
    tau2_s13  <= product2_s12[PRODUCT2_W-1:TAU_SHIFT];
  end

  // s13 sum, s14 saturation or the single-stage bypass
  always_ff @(posedge clk) begin
    y2_raw_s14 <= {{(RAW_W - D_W) {diff2_s13[D_W-1]}}, diff2_s13} +
        {{(RAW_W - Q2_W) {tau2_s13[Q2_W-1]}}, tau2_s13};
    y_s15 <= double_s14 ? saturate(y2_raw_s14) : y1_q[14];
  end

  // Only the filter fields of the two configurations are read here
  assign cfg_unused = ctrl_lane_cfg ^ lane_cfg_hold;
  assign token_flags_unused = {
    ingress_mwd_token_s4.run, ingress_mwd_token_s4.overrange, ingress_mwd_token_s4.stuck
  };

  assign mwd_lane_token_s15 = token_q[15];
  assign mwd_hitdet_marker_s14 = token_marker(token_q[14].kind);
  assign mwd_lane_y_s15 = y_s15;
  assign mwd_shaper_y_old_s16 = scatter_q[READ_Y_OLD];
  assign mwd_cft_y_delayed_s17 = scatter_q[READ_Y_DELAYED];
  assign mwd_arrival_x_s6 = x_s6;
  assign mwd_arrival_inv_tau1_s6 = inv_tau1_s6;

endmodule
