// Trapezoid, baseline estimator and energy pick.
// T is the running sum of y over L instants, kept per channel in a register
// file. The baseline takes the value of T at the end of each L-instant window
// when that window and the one after it were quiet, and replaces BASE with the
// mean once 2^B windows are in. The pick subtracts BASE from T at the instant
// the block state machine names.
module kgl_shaper
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
#(
    parameter  int unsigned SAMPLE_WIDTH = 14,
    localparam int unsigned HW           = SAMPLE_WIDTH + 4,
    localparam int unsigned E_W          = SAMPLE_WIDTH + 10
) (
    input logic clk,
    input logic rst_n,

    input kgl_lane_cfg_t ctrl_lane_cfg,

    // Filter output
    input kgl_lane_token_t mwd_lane_token_s15,
    input logic signed [HW-1:0] mwd_lane_y_s15,
    input logic [CHANNELS-1:0][HW-1:0] mwd_shaper_y_old_s16,

    // Channel trigger for the hit and the quiet test
    output logic shaper_lane_over_s16,

    // Baseline window step, one cycle after the block step
    input  logic hitdet_shaper_step,
    input  logic hitdet_shaper_clear,
    input  logic hitdet_shaper_window,
    input  logic hitdet_shaper_quiet,
    output logic shaper_hitdet_base_update,
    output logic shaper_ctrl_baseline_valid,

    // Energy pick
    input logic hitdet_shaper_pick_start,
    input logic [SEQ_W-1:0] hitdet_shaper_pick_seq,
    output logic signed [CHANNELS-1:0][E_W-1:0] shaper_record_energy
);

  localparam int unsigned T_W = SAMPLE_WIDTH + 9;
  localparam int unsigned ACC_W = T_W + 7;
  localparam int unsigned COUNT_W = BASELINE_LOG_W + 5;
  localparam int unsigned CMP_W = ((HW > THRESHOLD_W) ? HW : THRESHOLD_W) + 1;

  kgl_lane_token_t token_s16;
  kgl_lane_token_t token_s17;
  kgl_lane_token_t token_s18;
  logic signed [HW-1:0] y_s16;
  logic signed [HW-1:0] y_old_s16;
  logic signed [HW:0] diff_s17;
  logic signed [T_W-1:0] trap_q[CHANNELS];
  logic signed [T_W-1:0] trap_before_s17;
  logic signed [T_W-1:0] trap_s18;
  logic [THRESHOLD_W-1:0] threshold_s15;
  logic signed [CMP_W-1:0] y_wide_s15;
  logic signed [CMP_W-1:0] threshold_wide_s15;
  logic signed [ACC_W-1:0] base_shifted[CHANNELS];
  logic [ACC_W-T_W-1:0] base_top_unused[CHANNELS];

  logic signed [T_W-1:0] trap_gather_q[CHANNELS];
  logic signed [T_W-1:0] base_q[CHANNELS];
  logic signed [ACC_W-1:0] acc_q[CHANNELS];
  logic signed [T_W-1:0] window_value_q[CHANNELS];
  logic [WINDOW_W-1:0] length;
  logic [WINDOW_W-1:0] position_q;
  logic window_quiet_q;
  logic previous_quiet_q;
  logic previous_valid_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic window_end;
  logic window_quiet;
  logic take_window;
  logic update_q;
  logic baseline_valid_q;

  logic pick_armed_q;
  logic [SEQ_W-1:0] pick_seq_q;
  logic pick_s18;
  kgl_lane_cfg_t cfg_unused;
  kgl_lane_token_t token_unused;

  // Channel trigger, threshold and y both signed
  assign threshold_s15 = ctrl_lane_cfg.channel[mwd_lane_token_s15.channel].threshold;
  assign y_wide_s15 = {{(CMP_W - HW) {mwd_lane_y_s15[HW-1]}}, mwd_lane_y_s15};
  assign threshold_wide_s15 = {
    {(CMP_W - THRESHOLD_W) {threshold_s15[THRESHOLD_W-1]}}, threshold_s15
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_s16 <= '0;
      token_s17 <= '0;
      token_s18 <= '0;
    end else begin
      token_s16 <= mwd_lane_token_s15;
      token_s17 <= token_s16;
      token_s18 <= token_s17;
    end
  end

  always_ff @(posedge clk) begin
    y_s16 <= mwd_lane_y_s15;
    shaper_lane_over_s16 <= y_wide_s15 >= threshold_wide_s15;
  end

  // s16 difference, s17 running sum
  assign y_old_s16 = mwd_shaper_y_old_s16[token_s16.channel];

  always_ff @(posedge clk) begin
    diff_s17 <= {y_s16[HW-1], y_s16} - {y_old_s16[HW-1], y_old_s16};
  end

  assign trap_before_s17 = (token_s17.age == '0) ? '0 : trap_q[token_s17.channel];

  always_ff @(posedge clk) begin
    if (token_s17.kind == TOKEN_SAMPLE) begin
      trap_q[token_s17.channel] <= trap_before_s17 + {{(T_W - HW - 1) {diff_s17[HW]}}, diff_s17};
    end
    trap_s18 <= trap_before_s17 + {{(T_W - HW - 1) {diff_s17[HW]}}, diff_s17};
  end

  // s18 energy pick
  assign pick_s18 = pick_armed_q && (token_s18.kind == TOKEN_SAMPLE) && (token_s18.seq == pick_seq_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_armed_q <= 1'b0;
    end else if (hitdet_shaper_pick_start) begin
      pick_armed_q <= 1'b1;
    end else if (pick_s18 && (token_s18.channel == 2'd3)) begin
      pick_armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hitdet_shaper_pick_start) begin
      pick_seq_q <= hitdet_shaper_pick_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_s18) begin
      shaper_record_energy[token_s18.channel] <= {trap_s18[T_W-1], trap_s18} -
          {base_q[token_s18.channel][T_W-1], base_q[token_s18.channel]};
    end
  end

  // Window values, complete one cycle after channel 3 leaves s18
  always_ff @(posedge clk) begin
    if (token_s18.kind == TOKEN_SAMPLE) begin
      trap_gather_q[token_s18.channel] <= trap_s18;
    end
  end

  // Baseline windows
  assign length = window_clamp(ctrl_lane_cfg.trap_length);
  assign window_end = position_q == length - 1'b1;
  assign window_quiet = window_quiet_q && hitdet_shaper_quiet;
  assign take_window = hitdet_shaper_step && hitdet_shaper_window && window_end &&
      previous_valid_q && previous_quiet_q && window_quiet;
  assign count_next = count_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      window_quiet_q <= 1'b1;
      previous_quiet_q <= 1'b0;
      previous_valid_q <= 1'b0;
      count_q <= '0;
      update_q <= 1'b0;
      baseline_valid_q <= 1'b0;
    end else begin
      update_q <= 1'b0;
      if (hitdet_shaper_step && hitdet_shaper_clear) begin
        position_q <= '0;
        window_quiet_q <= 1'b1;
        previous_quiet_q <= 1'b0;
        previous_valid_q <= 1'b0;
        count_q <= '0;
        baseline_valid_q <= 1'b0;
      end else if (hitdet_shaper_step && hitdet_shaper_window) begin
        if (window_end) begin
          position_q <= '0;
          window_quiet_q <= 1'b1;
          previous_quiet_q <= window_quiet;
          previous_valid_q <= 1'b1;
        end else begin
          position_q <= position_q + 1'b1;
          window_quiet_q <= window_quiet;
        end
        if (take_window) begin
          if (count_next == (COUNT_W'(1) << ctrl_lane_cfg.baseline_log)) begin
            count_q  <= '0;
            update_q <= 1'b1;
          end else begin
            count_q <= count_next;
          end
        end
      end
      if (update_q) begin
        baseline_valid_q <= 1'b1;
      end
    end
  end

  // Accumulators, and BASE one cycle after the last window is added. The mean
  // of T values fits T again, so the top bits of the shifted sum are dropped.
  always_comb begin
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      base_shifted[channel] = acc_q[channel] >>> ctrl_lane_cfg.baseline_log;
      base_top_unused[channel] = base_shifted[channel][ACC_W-1:T_W];
    end
  end

  always_ff @(posedge clk) begin
    if (hitdet_shaper_step && hitdet_shaper_window && window_end) begin
      window_value_q <= trap_gather_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        acc_q[channel]  <= '0;
        base_q[channel] <= '0;
      end
    end else begin
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        if (hitdet_shaper_step && hitdet_shaper_clear) begin
          acc_q[channel]  <= '0;
          base_q[channel] <= '0;
        end else if (update_q) begin
          base_q[channel] <= base_shifted[channel][T_W-1:0];
          acc_q[channel]  <= '0;
        end else if (take_window) begin
          acc_q[channel] <= acc_q[channel] +
              {{(ACC_W - T_W) {window_value_q[channel][T_W-1]}}, window_value_q[channel]};
        end
      end
    end
  end

  // Only L, B and the channel thresholds are read here
  assign cfg_unused = ctrl_lane_cfg;
  assign token_unused = token_s18;

  assign shaper_hitdet_base_update = update_q;
  assign shaper_ctrl_baseline_valid = baseline_valid_q;

endmodule
