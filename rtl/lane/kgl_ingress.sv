// Lane ingress.
// The sequencer locks on a valid tag-0 sample, checks the tag rotation and
// numbers the instants. Every sample leaves as a token that carries its
// instant number, its age since the last clear, the configuration epoch it
// started in and the run bit of the cycle it arrived in. Pedestal, gain,
// overrange and stuck detection follow, and x leaves at stage 5.
module kgl_ingress
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
#(
    parameter  int unsigned SAMPLE_WIDTH = 14,
    localparam int unsigned X_W          = SAMPLE_WIDTH + 3
) (
    input logic clk,
    input logic rst_n,

    // ADC lane and time base
    input logic [SAMPLE_WIDTH-1:0] lane_sample,
    input logic [1:0] lane_tag,
    input logic lane_valid,
    input kgl_count_t ctrl_lane_time_count,
    input logic ctrl_lane_run,

    // Configuration, the copy held for instants before the last apply
    input kgl_lane_cfg_t ctrl_lane_cfg,
    input kgl_lane_cfg_t lane_cfg_hold,
    input logic lane_epoch,
    input logic hitdet_ingress_clear,
    output logic ingress_hitdet_locked,

    // Samples to the MWD
    output kgl_lane_token_t ingress_mwd_token_s4,
    output kgl_lane_token_t ingress_mwd_token_s5,
    output logic signed [X_W-1:0] ingress_mwd_x_s5,

    // Timestamp of an instant by its number
    input logic [TS_RING_W-1:0] cft_ingress_ts_seq,
    output kgl_count_t ingress_cft_ts,

    // Events and status
    output logic ingress_ctrl_tag_error,
    output logic [2:0] ingress_ctrl_overrange,
    output logic ingress_ctrl_stuck_event,
    output logic [CHANNELS-1:0] ingress_ctrl_stuck
);

  localparam int unsigned S_W = SAMPLE_WIDTH + 1;
  localparam int unsigned PART_W = S_W + 9;
  localparam int unsigned PRODUCT_W = SAMPLE_WIDTH + 19;
  localparam int unsigned GAIN_SHIFT = 14;
  localparam logic [PRODUCT_W-1:0] GAIN_ROUND = PRODUCT_W'(1) << (GAIN_SHIFT - 1);

  typedef enum logic [1:0] {
    LOCK_OFF  = 2'd0,
    LOCK_WAIT = 2'd1,
    LOCK_ON   = 2'd2
  } lock_state_e;

  // Input register
  logic in_valid_q;
  logic in_run_q;
  logic [1:0] in_tag_q;
  logic [SAMPLE_WIDTH-1:0] in_sample_q;
  kgl_count_t in_time_q;

  // Sequencer
  lock_state_e lock_q;
  lock_state_e lock_d;
  logic [1:0] expected_q;
  logic [SEQ_W-1:0] seq_q;
  logic [AGE_W-1:0] age_q;
  logic instant_epoch_q;
  kgl_token_kind_e token_kind;
  logic start_instant;
  logic fresh_instant;
  logic tag_error;
  logic sample_ok;
  logic start_ok;
  logic [SEQ_W-1:0] seq_next;
  logic [AGE_W-1:0] age_next;
  kgl_count_t ts_ring_q[TS_RING_DEPTH];

  // Stages
  kgl_lane_token_t token_s2;
  kgl_lane_token_t token_s3;
  kgl_lane_token_t token_s4;
  kgl_lane_token_t token_s5;
  logic [SAMPLE_WIDTH-1:0] raw_s2;
  logic [GAIN_W-1:0] gain_s3;
  logic [STUCK_LIMIT_W-1:0] stuck_limit_s4;
  kgl_lane_cfg_t cfg_unused;
  logic [SAMPLE_WIDTH-1:0] pedestal_s2;
  logic signed [S_W-1:0] s_s3;
  logic overrange_s2;
  logic [1:0] overrange_count_q;
  logic [2:0] overrange_total_s2;
  logic same_s2;
  logic same_s3;
  logic [SAMPLE_WIDTH-1:0] previous_raw_q[CHANNELS];
  logic [STUCK_LIMIT_W-1:0] run_q[CHANNELS];
  logic [STUCK_LIMIT_W-1:0] run_s3;
  logic [STUCK_LIMIT_W-1:0] run_s4;
  logic [CHANNELS-1:0] stuck_q;
  logic [CHANNELS-2:0] stuck_pending_q;
  logic [CHANNELS-2:0] entry_pending_q;
  logic [CHANNELS-2:0] entry_left_q;
  logic stuck_s4;
  logic stuck_before_s4;
  logic entry_s4;
  logic instant_end_s4;
  logic instant_fresh_s4;
  logic signed [PART_W-1:0] s_wide_s3;
  logic signed [PART_W-1:0] gain_low_s3;
  logic signed [PART_W-1:0] gain_high_s3;
  logic signed [PART_W-1:0] part_low_s4;
  logic signed [PART_W-1:0] part_high_s4;
  logic signed [PRODUCT_W-1:0] product_s4;
  logic signed [X_W-1:0] x_s5;
  logic [GAIN_SHIFT-1:0] x_low_unused;
  logic [PRODUCT_W-GAIN_SHIFT-X_W-1:0] x_top_unused;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= lane_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_tag_q    <= lane_tag;
    in_sample_q <= lane_sample;
    in_time_q   <= ctrl_lane_time_count;
    in_run_q    <= ctrl_lane_run;
  end

  // Lock and tag check
  assign sample_ok = in_valid_q && (in_tag_q == expected_q);
  assign start_ok  = in_valid_q && (in_tag_q == '0);

  always_comb begin
    lock_d = lock_q;
    token_kind = TOKEN_NONE;
    start_instant = 1'b0;
    fresh_instant = 1'b0;
    tag_error = 1'b0;
    unique case (lock_q)
      LOCK_OFF: begin
        if (hitdet_ingress_clear) begin
          if (!ctrl_lane_cfg.enable) begin
            token_kind = TOKEN_DISABLE;
          end else if (start_ok) begin
            lock_d = LOCK_ON;
            token_kind = TOKEN_SAMPLE;
            start_instant = 1'b1;
            fresh_instant = 1'b1;
          end else begin
            lock_d = LOCK_WAIT;
            token_kind = TOKEN_UNLOCK;
          end
        end
      end
      LOCK_WAIT: begin
        if (hitdet_ingress_clear && !ctrl_lane_cfg.enable) begin
          lock_d = LOCK_OFF;
          token_kind = TOKEN_DISABLE;
        end else if (start_ok) begin
          lock_d = LOCK_ON;
          token_kind = TOKEN_SAMPLE;
          start_instant = 1'b1;
          fresh_instant = 1'b1;
        end else if (hitdet_ingress_clear) begin
          token_kind = TOKEN_UNLOCK;
        end
      end
      LOCK_ON: begin
        if (hitdet_ingress_clear && !ctrl_lane_cfg.enable) begin
          lock_d = LOCK_OFF;
          token_kind = TOKEN_DISABLE;
        end else if (hitdet_ingress_clear && start_ok) begin
          // The clear comes before the tag check. A valid tag 0 starts a fresh
          // instant, also in a lane that relocked out of phase, and any other
          // sample waits for the next tag 0 without a tag error.
          token_kind = TOKEN_SAMPLE;
          start_instant = 1'b1;
          fresh_instant = 1'b1;
        end else if (hitdet_ingress_clear) begin
          lock_d = LOCK_WAIT;
          token_kind = TOKEN_UNLOCK;
        end else if (!sample_ok) begin
          lock_d = LOCK_WAIT;
          token_kind = TOKEN_ERROR;
          tag_error = 1'b1;
        end else begin
          token_kind = TOKEN_SAMPLE;
          start_instant = (expected_q == '0);
        end
      end
      default: begin
        lock_d = LOCK_OFF;
      end
    endcase
  end

  assign seq_next = start_instant ? seq_q + 1'b1 : seq_q;

  always_comb begin
    age_next = age_q;
    if (fresh_instant) begin
      age_next = '0;
    end else if (start_instant && (age_q != '1)) begin
      age_next = age_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= LOCK_OFF;
      expected_q <= '0;
      seq_q <= '0;
      age_q <= '0;
      instant_epoch_q <= 1'b0;
    end else begin
      lock_q <= lock_d;
      if (token_kind == TOKEN_SAMPLE) begin
        expected_q <= in_tag_q + 1'b1;
      end
      if (start_instant) begin
        seq_q <= seq_next;
        age_q <= age_next;
        instant_epoch_q <= lane_epoch;
      end
    end
  end

  // Timestamp of each instant, read back by the CFT search
  always_ff @(posedge clk) begin
    if (start_instant) begin
      ts_ring_q[seq_next[TS_RING_W-1:0]] <= in_time_q;
    end
  end

  assign ingress_cft_ts = ts_ring_q[cft_ingress_ts_seq];

  // s2 token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_s2 <= '0;
      ingress_ctrl_tag_error <= 1'b0;
    end else begin
      token_s2.kind <= token_kind;
      token_s2.channel <= in_tag_q;
      token_s2.epoch <= start_instant ? lane_epoch : instant_epoch_q;
      token_s2.age <= age_next;
      token_s2.seq <= seq_next;
      token_s2.run <= in_run_q;
      token_s2.overrange <= 1'b0;
      token_s2.stuck <= 1'b0;
      ingress_ctrl_tag_error <= tag_error;
    end
  end

  always_ff @(posedge clk) begin
    raw_s2 <= in_sample_q;
  end

  // s2 pedestal, overrange and code compare
  assign pedestal_s2 = (token_s2.epoch == lane_epoch) ?
      ctrl_lane_cfg.channel[token_s2.channel].pedestal[SAMPLE_WIDTH-1:0] :
      lane_cfg_hold.channel[token_s2.channel].pedestal[SAMPLE_WIDTH-1:0];
  assign overrange_s2 = (raw_s2 == '0) || (raw_s2 == '1);
  assign same_s2 = raw_s2 == previous_raw_q[token_s2.channel];

  always_ff @(posedge clk) begin
    if (token_s2.kind == TOKEN_SAMPLE) begin
      previous_raw_q[token_s2.channel] <= raw_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_s3 <= '0;
    end else begin
      token_s3 <= token_s2;
      token_s3.overrange <= overrange_s2;
    end
  end

  // OVERRANGE counts only samples of completed instants. We hold the count of
  // the instant in progress and release it with channel 3. Channel 0 restarts
  // it, so an instant cut by a tag error or a clear leaves nothing behind.
  assign overrange_total_s2 = ((token_s2.channel == '0) ? 3'd0 : {1'b0, overrange_count_q}) +
      {2'b00, overrange_s2};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrange_count_q <= '0;
      ingress_ctrl_overrange <= '0;
    end else begin
      if (token_s2.kind == TOKEN_SAMPLE) begin
        overrange_count_q <= overrange_total_s2[1:0];
      end
      ingress_ctrl_overrange <= ((token_s2.kind == TOKEN_SAMPLE) && (token_s2.channel == 2'd3)) ?
          overrange_total_s2 : 3'd0;
    end
  end

  // The gain is picked a stage ahead of its multiply, like 1/tau in the MWD
  always_ff @(posedge clk) begin
    s_s3 <= {1'b0, raw_s2} - {1'b0, pedestal_s2};
    same_s3 <= same_s2;
    gain_s3 <= (token_s2.epoch == lane_epoch) ? ctrl_lane_cfg.channel[token_s2.channel].gain :
        lane_cfg_hold.channel[token_s2.channel].gain;
  end

  // s3 gain partial products and run counter
  always_comb begin
    run_s3 = '0;
    if ((token_s3.age != '0) && same_s3) begin
      run_s3 = run_q[token_s3.channel];
      if (run_s3 != '1) begin
        run_s3 = run_s3 + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (token_s3.kind == TOKEN_SAMPLE) begin
      run_q[token_s3.channel] <= run_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_s4 <= '0;
    end else begin
      token_s4 <= token_s3;
    end
  end

  assign s_wide_s3 = {{(PART_W - S_W) {s_s3[S_W-1]}}, s_s3};
  assign gain_low_s3 = {{(PART_W - 8) {1'b0}}, gain_s3[7:0]};
  assign gain_high_s3 = {{(PART_W - (GAIN_W - 8)) {1'b0}}, gain_s3[GAIN_W-1:8]};

  always_ff @(posedge clk) begin
    part_low_s4  <= s_wide_s3 * gain_low_s3;
    part_high_s4 <= s_wide_s3 * gain_high_s3;
    run_s4       <= run_s3;
  end

  // s4 x and stuck state
  assign stuck_limit_s4 = (token_s4.epoch == lane_epoch) ? ctrl_lane_cfg.stuck_limit :
      lane_cfg_hold.stuck_limit;
  assign product_s4 = {{(PRODUCT_W - PART_W - 8) {part_high_s4[PART_W-1]}}, part_high_s4, 8'd0} +
      {{(PRODUCT_W - PART_W) {part_low_s4[PART_W-1]}}, part_low_s4} + GAIN_ROUND;

  // |x| < 2^(SW+2), so the bits above x are sign copies
  assign x_low_unused = product_s4[GAIN_SHIFT-1:0];
  assign x_top_unused = product_s4[PRODUCT_W-1:GAIN_SHIFT+X_W];
  assign stuck_s4 = (stuck_limit_s4 != '0) && (run_s4 >= stuck_limit_s4);
  assign stuck_before_s4 = (token_s4.age != '0) && stuck_q[token_s4.channel];
  assign entry_s4 = stuck_s4 && !stuck_before_s4;
  assign instant_end_s4 = (token_s4.kind == TOKEN_SAMPLE) && (token_s4.channel == 2'd3);
  assign instant_fresh_s4 = (token_s4.kind == TOKEN_SAMPLE) && (token_s4.channel == 2'd0) &&
      (token_s4.age == '0);

  // Stuck state and entries of channels 0 to 2 wait for channel 3, so an
  // instant cut by a tag error or a clear changes nothing. The entries then
  // leave one per cycle, each four cycles after its own sample, which ends
  // before the next channel 3 can arrive.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stuck_q <= '0;
      stuck_pending_q <= '0;
      entry_pending_q <= '0;
      entry_left_q <= '0;
      token_s5 <= '0;
      ingress_ctrl_stuck_event <= 1'b0;
    end else begin
      if ((token_s4.kind == TOKEN_SAMPLE) && (token_s4.channel != 2'd3)) begin
        stuck_pending_q[token_s4.channel] <= stuck_s4;
        entry_pending_q[token_s4.channel] <= entry_s4;
      end

      // A clear ends the stuck state at the first sample after it. An apply
      // that disables the lane or finds no tag 0 sends no instant, so its
      // marker clears it instead.
      if (instant_end_s4) begin
        stuck_q <= {stuck_s4, stuck_pending_q};
      end else if (instant_fresh_s4 || (token_s4.kind == TOKEN_UNLOCK) ||
                   (token_s4.kind == TOKEN_DISABLE)) begin
        stuck_q <= '0;
      end

      if (instant_end_s4) begin
        ingress_ctrl_stuck_event <= entry_pending_q[0];
        entry_left_q <= {entry_s4, entry_pending_q[2:1]};
      end else begin
        ingress_ctrl_stuck_event <= entry_left_q[0];
        entry_left_q <= {1'b0, entry_left_q[2:1]};
      end

      token_s5 <= token_s4;
      token_s5.stuck <= stuck_s4;
    end
  end

  always_ff @(posedge clk) begin
    x_s5 <= product_s4[GAIN_SHIFT+:X_W];
  end

  assign ingress_hitdet_locked = lock_q == LOCK_ON;
  assign ingress_mwd_token_s4 = token_s4;
  assign ingress_mwd_token_s5 = token_s5;
  assign ingress_mwd_x_s5 = x_s5;
  assign ingress_ctrl_stuck = stuck_q;

  // Only the ingress fields of the two configurations are read here
  assign cfg_unused = ctrl_lane_cfg ^ lane_cfg_hold;

endmodule
