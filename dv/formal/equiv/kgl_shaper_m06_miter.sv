// Gold and gate kgl_shaper with their hit records, around one kgl_hitdet
module kgl_shaper_m06_miter
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
#(
    parameter  int unsigned SAMPLE_WIDTH = 14,
    localparam int unsigned HW           = SAMPLE_WIDTH + 4,
    localparam int unsigned E_W          = SAMPLE_WIDTH + 10
) (
    input logic clk,
    input logic reset_request,

    // Configuration, run state and handshakes
    input kgl_lane_cfg_t ctrl_lane_cfg,
    input kgl_lane_cfg_t lane_cfg_hold,
    input logic lane_epoch,
    input logic ctrl_lane_run,
    input logic ctrl_lane_time_step,
    input logic ctrl_lane_commit,
    input logic ingress_hitdet_locked,

    // Token source and filter data
    input kgl_lane_token_t source_token,
    input logic mwd_hitdet_marker_s14,
    input logic signed [HW-1:0] mwd_lane_y_s15,
    input logic [CHANNELS-1:0][HW-1:0] mwd_shaper_y_old_s16,
    input logic arrival_hitdet_arrival_s17,

    // CFT results
    input logic [CHANNELS-1:0] cft_record_found,
    input logic [CHANNELS-1:0] cft_record_over,
    input logic [CHANNELS-1:0][FRACTION_W-1:0] cft_record_fraction,
    input kgl_count_t [CHANNELS-1:0] cft_record_ts,
    input logic [WALK_W-1:0] cft_record_walk
);

  // Reset in the first cycle, and at will later
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  // Token source
  // Samples follow the tag rotation of the ingress and a marker restarts it,
  // so this is a superset of what the MWD hands on at s15. A fresh channel 0
  // may also restart it in drain or unlocked with no hit leaving, as after a
  // clear that drops an instant in progress. Every other field, and every
  // gap, is free.
  logic [CHANNEL_W-1:0] source_channel_q;
  logic [SEQ_W-1:0] source_seq_q;
  logic source_restart;
  kgl_lane_token_t token_s15;

  assign source_restart = (source_token.channel == '0) && (source_token.age == '0) &&
      (u_hitdet.leave_q == '0) &&
      ((u_hitdet.state_q == BLOCK_DRAIN) || (u_hitdet.state_q == BLOCK_UNLOCKED));

  always_comb begin
    token_s15 = source_token;
    if (!rst_n) begin
      token_s15.kind = TOKEN_NONE;
    end
    if (token_s15.kind == TOKEN_SAMPLE) begin
      token_s15.channel = source_restart ? '0 : source_channel_q;
      token_s15.seq = (token_s15.channel == '0) ? source_seq_q + 1'b1 : source_seq_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_channel_q <= '0;
      source_seq_q <= '0;
    end else begin
      if (token_s15.kind == TOKEN_SAMPLE) begin
        source_channel_q <= token_s15.channel + 1'b1;
      end else if (token_s15.kind != TOKEN_NONE) begin
        source_channel_q <= '0;
      end
      if ((token_s15.kind == TOKEN_SAMPLE) && (token_s15.channel == '0)) begin
        source_seq_q <= source_seq_q + 1'b1;
      end
    end
  end

  always_comb begin
    assume (source_token.kind <= TOKEN_DISABLE);
  end

  // Shared block state machine
  logic shaper_lane_over_s16;
  logic shaper_hitdet_base_update;
  logic hitdet_shaper_step;
  logic hitdet_shaper_clear;
  logic hitdet_shaper_window;
  logic hitdet_shaper_quiet;
  logic hitdet_shaper_pick_start;
  logic [SEQ_W-1:0] hitdet_shaper_pick_seq;
  logic hitdet_record_launch;
  logic [CHANNELS-1:0] hitdet_record_stuck;
  logic hitdet_record_overrange;
  logic hitdet_record_pileup;
  logic record_hitdet_reject;
  logic record_hitdet_no_time;
  logic record_hitdet_busy;

  logic hitdet_ingress_clear_unused;
  logic commit_ack_unused;
  logic apply_unused;
  logic cft_search_start_unused;
  logic [SEQ_W-1:0] cft_search_seq_unused;
  logic cft_search_stop_unused;
  kgl_block_state_e state_unused;
  logic idle_unused;
  logic [5:0] events_unused;

  kgl_hitdet u_hitdet (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_lane_cfg             (ctrl_lane_cfg),
      .lane_cfg_hold             (lane_cfg_hold),
      .lane_epoch                (lane_epoch),
      .ctrl_lane_run             (ctrl_lane_run),
      .ctrl_lane_time_step       (ctrl_lane_time_step),
      .ctrl_lane_commit          (ctrl_lane_commit),
      .lane_ctrl_commit_ack      (commit_ack_unused),
      .lane_ctrl_apply           (apply_unused),
      .hitdet_ingress_clear      (hitdet_ingress_clear_unused),
      .ingress_hitdet_locked     (ingress_hitdet_locked),
      .mwd_lane_token_s15        (token_s15),
      .mwd_hitdet_marker_s14     (mwd_hitdet_marker_s14),
      .arrival_hitdet_arrival_s17(arrival_hitdet_arrival_s17),
      .shaper_lane_over_s16      (shaper_lane_over_s16),
      .hitdet_shaper_step        (hitdet_shaper_step),
      .hitdet_shaper_clear       (hitdet_shaper_clear),
      .hitdet_shaper_window      (hitdet_shaper_window),
      .hitdet_shaper_quiet       (hitdet_shaper_quiet),
      .shaper_hitdet_base_update (shaper_hitdet_base_update),
      .hitdet_shaper_pick_start  (hitdet_shaper_pick_start),
      .hitdet_shaper_pick_seq    (hitdet_shaper_pick_seq),
      .hitdet_cft_search_start   (cft_search_start_unused),
      .hitdet_cft_search_seq     (cft_search_seq_unused),
      .hitdet_cft_search_stop    (cft_search_stop_unused),
      .hitdet_record_launch      (hitdet_record_launch),
      .hitdet_record_stuck       (hitdet_record_stuck),
      .hitdet_record_overrange   (hitdet_record_overrange),
      .hitdet_record_pileup      (hitdet_record_pileup),
      .record_hitdet_reject      (record_hitdet_reject),
      .record_hitdet_no_time     (record_hitdet_no_time),
      .record_hitdet_busy        (record_hitdet_busy),
      .lane_ctrl_state           (state_unused),
      .lane_ctrl_idle            (idle_unused),
      .hitdet_ctrl_arrival       (events_unused[0]),
      .hitdet_ctrl_hit_opened    (events_unused[1]),
      .hitdet_ctrl_pileup        (events_unused[2]),
      .hitdet_ctrl_drain_loss    (events_unused[3]),
      .hitdet_ctrl_no_time       (events_unused[4]),
      .hitdet_ctrl_dead_time     (events_unused[5])
  );

  // Gold and gate shapers
  logic gate_over_s16;
  logic gate_base_update;
  logic gold_baseline_valid;
  logic gate_baseline_valid;
  logic signed [CHANNELS-1:0][E_W-1:0] gold_energy;
  logic signed [CHANNELS-1:0][E_W-1:0] gate_energy;

  kgl_shaper #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_gold (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_lane_cfg             (ctrl_lane_cfg),
      .mwd_lane_token_s15        (token_s15),
      .mwd_lane_y_s15            (mwd_lane_y_s15),
      .mwd_shaper_y_old_s16      (mwd_shaper_y_old_s16),
      .shaper_lane_over_s16      (shaper_lane_over_s16),
      .hitdet_shaper_step        (hitdet_shaper_step),
      .hitdet_shaper_clear       (hitdet_shaper_clear),
      .hitdet_shaper_window      (hitdet_shaper_window),
      .hitdet_shaper_quiet       (hitdet_shaper_quiet),
      .shaper_hitdet_base_update (shaper_hitdet_base_update),
      .shaper_ctrl_baseline_valid(gold_baseline_valid),
      .hitdet_shaper_pick_start  (hitdet_shaper_pick_start),
      .hitdet_shaper_pick_seq    (hitdet_shaper_pick_seq),
      .shaper_record_energy      (gold_energy)
  );

  kgl_shaper_gate #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_gate (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_lane_cfg             (ctrl_lane_cfg),
      .mwd_lane_token_s15        (token_s15),
      .mwd_lane_y_s15            (mwd_lane_y_s15),
      .mwd_shaper_y_old_s16      (mwd_shaper_y_old_s16),
      .shaper_lane_over_s16      (gate_over_s16),
      .hitdet_shaper_step        (hitdet_shaper_step),
      .hitdet_shaper_clear       (hitdet_shaper_clear),
      .hitdet_shaper_window      (hitdet_shaper_window),
      .hitdet_shaper_quiet       (hitdet_shaper_quiet),
      .shaper_hitdet_base_update (gate_base_update),
      .shaper_ctrl_baseline_valid(gate_baseline_valid),
      .hitdet_shaper_pick_start  (hitdet_shaper_pick_start),
      .hitdet_shaper_pick_seq    (hitdet_shaper_pick_seq),
      .shaper_record_energy      (gate_energy)
  );

  // Gold and gate hit records
  logic [4:0] gold_walk_index;
  logic [4:0] gate_walk_index;
  logic gate_reject;
  logic gate_no_time;
  logic gate_busy;
  logic gold_hit_valid;
  logic gate_hit_valid;
  kgl_hit_t gold_hit;
  kgl_hit_t gate_hit;

  kgl_hit_record #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_gold_record (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_lane_cfg          (ctrl_lane_cfg),
      .hitdet_record_launch   (hitdet_record_launch),
      .hitdet_record_stuck    (hitdet_record_stuck),
      .hitdet_record_overrange(hitdet_record_overrange),
      .hitdet_record_pileup   (hitdet_record_pileup),
      .shaper_record_energy   (gold_energy),
      .cft_record_found       (cft_record_found),
      .cft_record_over        (cft_record_over),
      .cft_record_fraction    (cft_record_fraction),
      .cft_record_ts          (cft_record_ts),
      .record_cft_walk_index  (gold_walk_index),
      .cft_record_walk        (cft_record_walk),
      .record_hitdet_reject   (record_hitdet_reject),
      .record_hitdet_no_time  (record_hitdet_no_time),
      .record_hitdet_busy     (record_hitdet_busy),
      .lane_build_hit_valid   (gold_hit_valid),
      .lane_build_hit         (gold_hit)
  );

  kgl_hit_record #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_gate_record (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_lane_cfg          (ctrl_lane_cfg),
      .hitdet_record_launch   (hitdet_record_launch),
      .hitdet_record_stuck    (hitdet_record_stuck),
      .hitdet_record_overrange(hitdet_record_overrange),
      .hitdet_record_pileup   (hitdet_record_pileup),
      .shaper_record_energy   (gate_energy),
      .cft_record_found       (cft_record_found),
      .cft_record_over        (cft_record_over),
      .cft_record_fraction    (cft_record_fraction),
      .cft_record_ts          (cft_record_ts),
      .record_cft_walk_index  (gate_walk_index),
      .cft_record_walk        (cft_record_walk),
      .record_hitdet_reject   (gate_reject),
      .record_hitdet_no_time  (gate_no_time),
      .record_hitdet_busy     (gate_busy),
      .lane_build_hit_valid   (gate_hit_valid),
      .lane_build_hit         (gate_hit)
  );

  // The fields that set Heff and the pick offset change only while no hit is
  // open, leaving or about to start its pick, which is where the controller
  // applies a configuration. Every other field may change in any cycle.
  localparam int unsigned LENGTHS_W = 1 + 3 * WINDOW_W + GAP_W + CFT_DELAY_W + HOLDOFF_W;

  function automatic logic [LENGTHS_W-1:0] lengths(input kgl_lane_cfg_t cfg);
    return {cfg.double_mwd, cfg.m1, cfg.m2, cfg.trap_length, cfg.gap, cfg.cft_delay, cfg.holdoff};
  endfunction

  logic [LENGTHS_W-1:0] lengths_q;
  logic lengths_held;
  logic quiescent_q;

  always_ff @(posedge clk) begin
    lengths_q <= lengths(ctrl_lane_cfg);
    quiescent_q <= (u_hitdet.leave_q == '0) && !hitdet_shaper_pick_start && (
        (u_hitdet.state_q == BLOCK_DISABLED) || (u_hitdet.state_q == BLOCK_UNLOCKED) ||
        (u_hitdet.state_q == BLOCK_DRAIN));
  end

  assign lengths_held = lengths(ctrl_lane_cfg) == lengths_q;

  always_comb begin
    assume (!started_q || lengths_held || quiescent_q);
  end

  // Same data state in both copies before the reset
  always_comb begin
    if (!started_q) begin
      assume (u_gold.y_s16 == u_gate.y_s16);
      assume (shaper_lane_over_s16 == gate_over_s16);
      assume (u_gold.diff_s17 == u_gate.diff_s17);
      assume (u_gold.trap_q == u_gate.trap_q);
      assume (u_gold.trap_s18 == u_gate.trap_s18);
      assume (u_gold.pick_seq_q == u_gate.pick_seq_q);
      assume (gold_energy == gate_energy);
      assume (u_gold.trap_gather_q == u_gate.trap_gather_q);
      assume (u_gold.window_value_q == u_gate.window_value_q);
      assume (u_gold_record.energy_q == u_gate_record.energy_q);
      assume (u_gold_record.found_q == u_gate_record.found_q);
      assume (u_gold_record.fraction_q == u_gate_record.fraction_q);
      assume (u_gold_record.ts_q == u_gate_record.ts_q);
      assume (u_gold_record.qualified_q == u_gate_record.qualified_q);
      assume (u_gold_record.flags_q == u_gate_record.flags_q);
      assume (u_gold_record.energy_bits_q == u_gate_record.energy_bits_q);
      assume (u_gold_record.pair_low_s2 == u_gate_record.pair_low_s2);
      assume (u_gold_record.pair_high_s2 == u_gate_record.pair_high_s2);
      assume (u_gold_record.pair_low_valid_s2 == u_gate_record.pair_low_valid_s2);
      assume (u_gold_record.pair_high_valid_s2 == u_gate_record.pair_high_valid_s2);
      assume (u_gold_record.pair_low_energy_s2 == u_gate_record.pair_low_energy_s2);
      assume (u_gold_record.pair_high_energy_s2 == u_gate_record.pair_high_energy_s2);
      assume (u_gold_record.timing_channel_q == u_gate_record.timing_channel_q);
      assume (u_gold_record.timed_s3 == u_gate_record.timed_s3);
      assume (u_gold_record.timing_energy_s3 == u_gate_record.timing_energy_s3);
      assume (u_gold_record.found_s4 == u_gate_record.found_s4);
      assume (u_gold_record.fraction_s4 == u_gate_record.fraction_s4);
      assume (u_gold_record.ts_s4 == u_gate_record.ts_s4);
      assume (u_gold_record.timing_energy_s4 == u_gate_record.timing_energy_s4);
      assume (u_gold_record.shifted_s4 == u_gate_record.shifted_s4);
      assume (u_gold_record.timed_s4 == u_gate_record.timed_s4);
      assume (u_gold_record.drop_no_time_s5 == u_gate_record.drop_no_time_s5);
      assume (u_gold_record.crossing_time_s5 == u_gate_record.crossing_time_s5);
      assume (u_gold_record.walk_s5 == u_gate_record.walk_s5);
      assume (gold_hit == gate_hit);
    end
  end

  // Outputs the rest of the lane sees
  assert property (@(posedge clk) shaper_lane_over_s16 == gate_over_s16);
  assert property (@(posedge clk) shaper_hitdet_base_update == gate_base_update);
  assert property (@(posedge clk) gold_baseline_valid == gate_baseline_valid);
  assert property (@(posedge clk) gold_walk_index == gate_walk_index);
  assert property (@(posedge clk) record_hitdet_reject == gate_reject);
  assert property (@(posedge clk) record_hitdet_no_time == gate_no_time);
  assert property (@(posedge clk) record_hitdet_busy == gate_busy);
  assert property (@(posedge clk) gold_hit_valid == gate_hit_valid);
  assert property (@(posedge clk) gold_hit == gate_hit);

  // Energies taken in by a launch
  assert property (@(posedge clk) !hitdet_record_launch || (gold_energy == gate_energy));

  // Data state the fault does not reach stays equal
  assert property (@(posedge clk) u_gold.y_s16 == u_gate.y_s16);
  assert property (@(posedge clk) u_gold.diff_s17 == u_gate.diff_s17);
  assert property (@(posedge clk) u_gold.trap_q == u_gate.trap_q);
  assert property (@(posedge clk) u_gold.trap_s18 == u_gate.trap_s18);
  assert property (@(posedge clk) u_gold.pick_seq_q == u_gate.pick_seq_q);
  assert property (@(posedge clk) u_gold.trap_gather_q == u_gate.trap_gather_q);
  assert property (@(posedge clk) u_gold.window_value_q == u_gate.window_value_q);
  assert property (@(posedge clk) u_gold.token_s18 == u_gate.token_s18);
  assert property (@(posedge clk) u_gold.token_s17 == u_gate.token_s17);
  assert property (@(posedge clk) u_gold.token_s16 == u_gate.token_s16);
  assert property (@(posedge clk) u_gold.base_q == u_gate.base_q);
  assert property (@(posedge clk) u_gold.acc_q == u_gate.acc_q);
  assert property (@(posedge clk) u_gold.position_q == u_gate.position_q);
  assert property (@(posedge clk) u_gold.window_quiet_q == u_gate.window_quiet_q);
  assert property (@(posedge clk) u_gold.previous_quiet_q == u_gate.previous_quiet_q);
  assert property (@(posedge clk) u_gold.previous_valid_q == u_gate.previous_valid_q);
  assert property (@(posedge clk) u_gold.count_q == u_gate.count_q);
  assert property (@(posedge clk) u_gold.update_q == u_gate.update_q);
  assert property (@(posedge clk) u_gold_record.energy_q == u_gate_record.energy_q);
  assert property (@(posedge clk) u_gold_record.energy_bits_q == u_gate_record.energy_bits_q);
  assert property (@(posedge clk) u_gold_record.valid_q == u_gate_record.valid_q);
  assert property (@(posedge clk) u_gold_record.found_q == u_gate_record.found_q);
  assert property (@(posedge clk) u_gold_record.fraction_q == u_gate_record.fraction_q);
  assert property (@(posedge clk) u_gold_record.ts_q == u_gate_record.ts_q);
  assert property (@(posedge clk) u_gold_record.qualified_q == u_gate_record.qualified_q);
  assert property (@(posedge clk) u_gold_record.flags_q == u_gate_record.flags_q);
  assert property (@(posedge clk) u_gold_record.pair_low_s2 == u_gate_record.pair_low_s2);
  assert property (@(posedge clk) u_gold_record.pair_high_s2 == u_gate_record.pair_high_s2);
  assert property (@(posedge clk)
      u_gold_record.pair_low_valid_s2 == u_gate_record.pair_low_valid_s2);
  assert property (@(posedge clk)
      u_gold_record.pair_high_valid_s2 == u_gate_record.pair_high_valid_s2);
  assert property (@(posedge clk)
      u_gold_record.pair_low_energy_s2 == u_gate_record.pair_low_energy_s2);
  assert property (@(posedge clk)
      u_gold_record.pair_high_energy_s2 == u_gate_record.pair_high_energy_s2);
  assert property (@(posedge clk) u_gold_record.timing_channel_q == u_gate_record.timing_channel_q);
  assert property (@(posedge clk) u_gold_record.timed_s3 == u_gate_record.timed_s3);
  assert property (@(posedge clk) u_gold_record.timing_energy_s3 == u_gate_record.timing_energy_s3);
  assert property (@(posedge clk) u_gold_record.found_s4 == u_gate_record.found_s4);
  assert property (@(posedge clk) u_gold_record.fraction_s4 == u_gate_record.fraction_s4);
  assert property (@(posedge clk) u_gold_record.ts_s4 == u_gate_record.ts_s4);
  assert property (@(posedge clk) u_gold_record.timing_energy_s4 == u_gate_record.timing_energy_s4);
  assert property (@(posedge clk) u_gold_record.shifted_s4 == u_gate_record.shifted_s4);
  assert property (@(posedge clk) u_gold_record.timed_s4 == u_gate_record.timed_s4);
  assert property (@(posedge clk) u_gold_record.drop_no_time_s5 == u_gate_record.drop_no_time_s5);
  assert property (@(posedge clk) u_gold_record.crossing_time_s5 == u_gate_record.crossing_time_s5);
  assert property (@(posedge clk) u_gold_record.walk_s5 == u_gate_record.walk_s5);

  // Checker state
  // The rotation as seen at s18: the channel due next there and the number
  // of the last instant whose channel 0 has passed.
  kgl_lane_token_t token_s16;
  kgl_lane_token_t token_s17;
  kgl_lane_token_t token_s18;
  logic [CHANNEL_W-1:0] next_channel_q;
  logic [SEQ_W-1:0] instant_seq_q;
  logic [1:0] settled_q;
  logic pick_started_q;
  logic [CHANNELS-1:0] picked_q;
  logic [CHANNEL_W-1:0] s17_channel;
  logic [SEQ_W-1:0] s17_seq;
  logic [CHANNEL_W-1:0] s16_channel;
  logic [SEQ_W-1:0] s16_seq;
  logic [CHANNEL_W-1:0] s15_channel;
  logic [SEQ_W-1:0] s15_seq;
  logic [SEQ_W-1:0] instants_done;
  logic [SEQ_W-1:0] pick_instant;
  logic [SEQ_W-1:0] pick_offset;
  logic [CHANNELS-1:0] pick_channel;
  logic [CHANNELS-1:0] picked_expected;
  logic busy;

  assign token_s16 = u_gold.token_s16;
  assign token_s17 = u_gold.token_s17;
  assign token_s18 = u_gold.token_s18;

  // A restart in flight keeps the block out of idle and busy, with no hit
  // leaving, until it has passed s18
  function automatic logic fits(input logic [CHANNEL_W-1:0] channel, input logic [SEQ_W-1:0] seq,
                                input kgl_lane_token_t token);
    logic restart;
    restart = (token.channel == '0) && (token.age == '0) && (token.seq == seq + 1'b1) &&
        (u_hitdet.leave_q == '0) && (u_hitdet.state_q != BLOCK_IDLE) &&
        (u_hitdet.state_q != BLOCK_BUSY);
    return (token.kind != TOKEN_SAMPLE) || restart || ((token.channel == channel) &&
        (token.seq == ((channel == '0) ? seq + 1'b1 : seq)));
  endfunction

  function automatic logic [CHANNEL_W-1:0] next_channel(input logic [CHANNEL_W-1:0] channel,
                                                        input kgl_lane_token_t token);
    if (token.kind == TOKEN_SAMPLE) begin
      return token.channel + 1'b1;
    end
    return (token.kind == TOKEN_NONE) ? channel : '0;
  endfunction

  function automatic logic [SEQ_W-1:0] next_seq(input logic [SEQ_W-1:0] seq,
                                                input kgl_lane_token_t token);
    return ((token.kind == TOKEN_SAMPLE) && (token.channel == '0)) ? seq + 1'b1 : seq;
  endfunction

  function automatic kgl_lane_token_t block_view(input kgl_lane_token_t token);
    kgl_lane_token_t block;
    block = token;
    if ((token.kind == TOKEN_SAMPLE) && (token.channel != 2'd3)) begin
      block.kind = TOKEN_NONE;
    end
    return block;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_channel_q <= '0;
      instant_seq_q <= '0;
      settled_q <= '0;
      pick_started_q <= 1'b0;
      picked_q <= '0;
    end else begin
      next_channel_q <= next_channel(next_channel_q, token_s18);
      instant_seq_q  <= next_seq(instant_seq_q, token_s18);
      if (!lengths_held) begin
        settled_q <= '0;
      end else if (settled_q != 2'd3) begin
        settled_q <= settled_q + 1'b1;
      end
      if (hitdet_shaper_pick_start) begin
        pick_started_q <= 1'b1;
        picked_q <= '0;
      end else begin
        picked_q <= picked_q | pick_channel;
      end
    end
  end

  assign pick_channel = u_gold.pick_s18 ? (CHANNELS'(1) << token_s18.channel) : '0;

  // Rotation state in front of each stage
  assign s17_channel = next_channel(next_channel_q, token_s18);
  assign s17_seq = next_seq(instant_seq_q, token_s18);
  assign s16_channel = next_channel(s17_channel, token_s17);
  assign s16_seq = next_seq(s17_seq, token_s17);
  assign s15_channel = next_channel(s16_channel, token_s16);
  assign s15_seq = next_seq(s16_seq, token_s16);

  // Hit progress: instants whose channel 3 has passed s18 since the one
  // that opened the hit
  assign busy = u_hitdet.state_q == BLOCK_BUSY;
  assign instants_done = instant_seq_q - u_hitdet.hit_seq_q - SEQ_W'(next_channel_q != '0);
  assign pick_offset = SEQ_W'(u_hitdet.pick_offset_q);
  assign pick_instant = u_hitdet.hit_seq_q + pick_offset;
  assign picked_expected = (instant_seq_q == pick_instant) ?
      ((CHANNELS'(1) << next_channel_q) - 1'b1) : '0;

  // Token pipelines and the rotation
  assert property (@(posedge clk) !rst_n || (source_channel_q == s15_channel));
  assert property (@(posedge clk) !rst_n || (source_seq_q == s15_seq));
  assert property (@(posedge clk) !rst_n || fits(next_channel_q, instant_seq_q, token_s18));
  assert property (@(posedge clk) !rst_n || fits(s17_channel, s17_seq, token_s17));
  assert property (@(posedge clk) !rst_n || fits(s16_channel, s16_seq, token_s16));
  assert property (@(posedge clk) u_hitdet.block_s16 == block_view(token_s16));
  assert property (@(posedge clk) u_hitdet.block_s17 == block_view(token_s17));
  assert property (@(posedge clk) u_hitdet.block_s18 == block_view(token_s18));

  // Lengths settle two cycles after a reset or a change
  logic [WINDOW_W-1:0] trap_length;
  logic [LENGTH_W-1:0] gap_expected;
  logic [  SPAN_W-1:0] offset_expected;

  assign trap_length = window_clamp(ctrl_lane_cfg.trap_length);
  assign gap_expected = LENGTH_W'(ctrl_lane_cfg.gap) + LENGTH_W'(trap_length) + 1'b1;
  assign offset_expected = SPAN_W'(ctrl_lane_cfg.gap) + SPAN_W'(trap_length);

  assert property (@(posedge clk) (settled_q == '0) || !lengths_held || (
      (u_hitdet.holdoff_candidate_q == LENGTH_W'(ctrl_lane_cfg.holdoff)) &&
      (u_hitdet.gap_candidate_q == gap_expected) &&
      (u_hitdet.protect_candidate_q == LENGTH_W'(u_hitdet.protect_live) + 1'b1) &&
      (u_hitdet.pick_offset_q == offset_expected)));
  assert property (@(posedge clk) (settled_q < 2'd2) || !lengths_held ||
      (u_hitdet.heff_q == u_hitdet.holdoff));
  assert property (@(posedge clk) !(busy || hitdet_shaper_pick_start || (u_hitdet.leave_q != '0)) ||
      ((settled_q == 2'd3) && lengths_held));

  // A busy hit counts its instants, and its pick is armed for instant
  // hit + offset until all four channels of that instant have passed
  assert property (@(posedge clk) !busy || pick_started_q || hitdet_shaper_pick_start);
  assert property (@(posedge clk) !busy ||
      ((u_hitdet.busy_left_q != '0) && (u_hitdet.busy_left_q < u_hitdet.heff_q)));
  assert property (@(posedge clk) !busy ||
      (instants_done == SEQ_W'(u_hitdet.heff_q - 1'b1 - u_hitdet.busy_left_q)));
  assert property (@(posedge clk) !hitdet_shaper_pick_start || (busy && (instants_done == '0) &&
      (hitdet_shaper_pick_seq == pick_instant)));
  assert property (@(posedge clk) !busy || hitdet_shaper_pick_start ||
      (instants_done >= pick_offset) || (u_gold.pick_armed_q &&
      (u_gold.pick_seq_q == pick_instant) && (picked_q == picked_expected)));
  assert property (@(posedge clk) !busy || hitdet_shaper_pick_start ||
      (instants_done < pick_offset) || (picked_q == '1));

  // A leaving hit has its energies, and no new hit opens before it leaves
  assert property (@(posedge clk) (u_hitdet.leave_q == '0) || (pick_started_q && (picked_q == '1)));
  assert property (@(posedge clk) (u_hitdet.leave_q == '0) || (!hitdet_shaper_pick_start && !busy));
  assert property (@(posedge clk) (u_hitdet.leave_q == '0) ||
      (3'(next_channel_q) + u_hitdet.leave_q <= 3'd4));

  // Both arm flags agree once a pick has started, and a channel picked
  // since then holds the same energy in both
  assert property (@(posedge clk) pick_started_q || !u_gold.pick_armed_q);
  assert property (@(posedge clk) !pick_started_q || (u_gold.pick_armed_q == u_gate.pick_armed_q));

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    assert property (@(posedge clk) !pick_started_q || !picked_q[channel] ||
        (gold_energy[channel] == gate_energy[channel]));
  end

endmodule
