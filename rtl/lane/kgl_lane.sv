// Per-block lane
module kgl_lane
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
#(
    parameter int unsigned SAMPLE_WIDTH = 14
) (
    input logic clk,
    input logic rst_n,

    // ADC lane
    input logic [SAMPLE_WIDTH-1:0] lane_sample,
    input logic [1:0] lane_tag,
    input logic lane_valid,

    // Time base and run state from kgl_ctrl
    input kgl_count_t ctrl_lane_time_count,
    input logic ctrl_lane_time_step,
    input logic ctrl_lane_run,
    input logic ctrl_lane_snapshot_enable,

    // Active configuration and the commit handshake
    input kgl_lane_cfg_t ctrl_lane_cfg,
    input logic ctrl_lane_commit,
    output logic lane_ctrl_commit_ack,
    output logic lane_ctrl_apply,

    // Walk table port
    input logic ctrl_lane_walk_write,
    input logic [4:0] ctrl_lane_walk_index,
    input logic [WALK_W-1:0] ctrl_lane_walk_data,
    output logic [WALK_W-1:0] lane_ctrl_walk_data,

    // Status and counter strobes
    output kgl_block_state_e lane_ctrl_state,
    output logic [CHANNELS-1:0] lane_ctrl_stuck,
    output logic lane_ctrl_baseline_valid,
    output logic lane_ctrl_idle,
    output kgl_lane_events_t lane_ctrl_events,

    // Hits to the block builder, never stalled
    output logic lane_build_hit_valid,
    output kgl_hit_t lane_build_hit,

    // Snapshot packet buffer read side
    output logic lane_egress_snap_valid,
    output kgl_snap_desc_t lane_egress_snap_desc,
    input logic egress_lane_snap_pop,
    input logic egress_lane_snap_read,
    input logic [SNAP_ADDR_W-1:0] egress_lane_snap_address,
    output logic [63:0] lane_egress_snap_data

);

  localparam int unsigned X_W = SAMPLE_WIDTH + 3;
  localparam int unsigned HW = SAMPLE_WIDTH + 4;
  localparam int unsigned E_W = SAMPLE_WIDTH + 10;

  // Epoch and the configuration of instants that started before the apply
  logic epoch_q;
  kgl_lane_cfg_t cfg_hold_q;
  logic baseline_stale_q;
  logic shaper_ctrl_baseline_valid;

  // Ingress
  kgl_lane_token_t ingress_mwd_token_s4;
  kgl_lane_token_t ingress_mwd_token_s5;
  logic signed [X_W-1:0] ingress_mwd_x_s5;
  logic [TS_RING_W-1:0] cft_ingress_ts_seq;
  kgl_count_t ingress_cft_ts;
  logic ingress_ctrl_tag_error;
  logic [2:0] ingress_ctrl_overrange;
  logic ingress_ctrl_stuck_event;
  logic ingress_hitdet_locked;

  // MWD
  kgl_lane_token_t mwd_lane_token_s15;
  logic mwd_hitdet_marker_s14;
  logic signed [HW-1:0] mwd_lane_y_s15;
  logic [CHANNELS-1:0][HW-1:0] mwd_shaper_y_old_s16;
  logic [CHANNELS-1:0][HW-1:0] mwd_cft_y_delayed_s17;
  logic signed [X_W-1:0] mwd_arrival_x_s6;
  logic [INV_TAU_W-1:0] mwd_arrival_inv_tau1_s6;

  // Arrival detector
  logic arrival_hitdet_arrival_s17;

  // Shaper
  logic shaper_lane_over_s16;
  logic shaper_hitdet_base_update;
  logic [CHANNELS-1:0][E_W-1:0] shaper_record_energy;

  // CFT
  logic [CHANNELS-1:0] cft_record_found;
  logic [CHANNELS-1:0] cft_record_over;
  logic [CHANNELS-1:0][FRACTION_W-1:0] cft_record_fraction;
  kgl_count_t [CHANNELS-1:0] cft_record_ts;
  logic [WALK_W-1:0] cft_record_walk;

  // Hit detector
  logic hitdet_ingress_clear;
  logic hitdet_shaper_step;
  logic hitdet_shaper_clear;
  logic hitdet_shaper_window;
  logic hitdet_shaper_quiet;
  logic hitdet_shaper_pick_start;
  logic [SEQ_W-1:0] hitdet_shaper_pick_seq;
  logic hitdet_cft_search_start;
  logic [SEQ_W-1:0] hitdet_cft_search_seq;
  logic hitdet_cft_search_stop;
  logic hitdet_record_launch;
  logic [CHANNELS-1:0] hitdet_record_stuck;
  logic hitdet_record_overrange;
  logic hitdet_record_pileup;
  logic hitdet_ctrl_arrival;
  logic hitdet_ctrl_hit_opened;
  logic hitdet_ctrl_pileup;
  logic hitdet_ctrl_drain_loss;
  logic hitdet_ctrl_no_time;
  logic hitdet_ctrl_dead_time;

  // Hit record
  logic [4:0] record_cft_walk_index;
  logic record_hitdet_reject;
  logic record_hitdet_no_time;
  logic record_hitdet_busy;

  // Snapshots
  logic snapshot_ctrl_drop;

  // The controller copies shadow to active at the end of the apply pulse
  // cycle, so ctrl_lane_cfg still carries the old configuration as we hold it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
    end else if (lane_ctrl_apply) begin
      epoch_q <= !epoch_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_ctrl_apply) begin
      cfg_hold_q <= ctrl_lane_cfg;
    end
  end

  // Baseline valid drops at the apply. The shaper clears its own flag only at
  // the first instant after the clear, which a block that the apply disabled
  // never reaches.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      baseline_stale_q <= 1'b0;
    end else if (lane_ctrl_apply) begin
      baseline_stale_q <= 1'b1;
    end else if (hitdet_shaper_step && hitdet_shaper_clear) begin
      baseline_stale_q <= 1'b0;
    end
  end

  assign lane_ctrl_baseline_valid = shaper_ctrl_baseline_valid && !baseline_stale_q;

  kgl_ingress #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_ingress (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .lane_sample             (lane_sample),
      .lane_tag                (lane_tag),
      .lane_valid              (lane_valid),
      .ctrl_lane_time_count    (ctrl_lane_time_count),
      .ctrl_lane_run           (ctrl_lane_run),
      .ctrl_lane_cfg           (ctrl_lane_cfg),
      .lane_cfg_hold           (cfg_hold_q),
      .lane_epoch              (epoch_q),
      .hitdet_ingress_clear    (hitdet_ingress_clear),
      .ingress_hitdet_locked   (ingress_hitdet_locked),
      .ingress_mwd_token_s4    (ingress_mwd_token_s4),
      .ingress_mwd_token_s5    (ingress_mwd_token_s5),
      .ingress_mwd_x_s5        (ingress_mwd_x_s5),
      .cft_ingress_ts_seq      (cft_ingress_ts_seq),
      .ingress_cft_ts          (ingress_cft_ts),
      .ingress_ctrl_tag_error  (ingress_ctrl_tag_error),
      .ingress_ctrl_overrange  (ingress_ctrl_overrange),
      .ingress_ctrl_stuck_event(ingress_ctrl_stuck_event),
      .ingress_ctrl_stuck      (lane_ctrl_stuck)
  );

  kgl_mwd #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_mwd (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_lane_cfg          (ctrl_lane_cfg),
      .lane_cfg_hold          (cfg_hold_q),
      .lane_epoch             (epoch_q),
      .ingress_mwd_token_s4   (ingress_mwd_token_s4),
      .ingress_mwd_token_s5   (ingress_mwd_token_s5),
      .ingress_mwd_x_s5       (ingress_mwd_x_s5),
      .mwd_lane_token_s15     (mwd_lane_token_s15),
      .mwd_hitdet_marker_s14  (mwd_hitdet_marker_s14),
      .mwd_lane_y_s15         (mwd_lane_y_s15),
      .mwd_shaper_y_old_s16   (mwd_shaper_y_old_s16),
      .mwd_cft_y_delayed_s17  (mwd_cft_y_delayed_s17),
      .mwd_arrival_x_s6       (mwd_arrival_x_s6),
      .mwd_arrival_inv_tau1_s6(mwd_arrival_inv_tau1_s6)
  );

  kgl_arrival #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_arrival (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_lane_cfg             (ctrl_lane_cfg),
      .lane_cfg_hold             (cfg_hold_q),
      .lane_epoch                (epoch_q),
      .ingress_mwd_token_s5      (ingress_mwd_token_s5),
      .ingress_mwd_x_s5          (ingress_mwd_x_s5),
      .mwd_arrival_x_s6          (mwd_arrival_x_s6),
      .mwd_arrival_inv_tau1_s6   (mwd_arrival_inv_tau1_s6),
      .arrival_hitdet_arrival_s17(arrival_hitdet_arrival_s17)
  );

  kgl_shaper #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_shaper (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_lane_cfg             (ctrl_lane_cfg),
      .mwd_lane_token_s15        (mwd_lane_token_s15),
      .mwd_lane_y_s15            (mwd_lane_y_s15),
      .mwd_shaper_y_old_s16      (mwd_shaper_y_old_s16),
      .shaper_lane_over_s16      (shaper_lane_over_s16),
      .hitdet_shaper_step        (hitdet_shaper_step),
      .hitdet_shaper_clear       (hitdet_shaper_clear),
      .hitdet_shaper_window      (hitdet_shaper_window),
      .hitdet_shaper_quiet       (hitdet_shaper_quiet),
      .shaper_hitdet_base_update (shaper_hitdet_base_update),
      .shaper_ctrl_baseline_valid(shaper_ctrl_baseline_valid),
      .hitdet_shaper_pick_start  (hitdet_shaper_pick_start),
      .hitdet_shaper_pick_seq    (hitdet_shaper_pick_seq),
      .shaper_record_energy      (shaper_record_energy)
  );

  kgl_cft #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_cft (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_lane_cfg          (ctrl_lane_cfg),
      .mwd_lane_token_s15     (mwd_lane_token_s15),
      .mwd_lane_y_s15         (mwd_lane_y_s15),
      .mwd_cft_y_delayed_s17  (mwd_cft_y_delayed_s17),
      .shaper_lane_over_s16   (shaper_lane_over_s16),
      .cft_ingress_ts_seq     (cft_ingress_ts_seq),
      .ingress_cft_ts         (ingress_cft_ts),
      .hitdet_cft_search_start(hitdet_cft_search_start),
      .hitdet_cft_search_seq  (hitdet_cft_search_seq),
      .hitdet_cft_search_stop (hitdet_cft_search_stop),
      .cft_record_found       (cft_record_found),
      .cft_record_over        (cft_record_over),
      .cft_record_fraction    (cft_record_fraction),
      .cft_record_ts          (cft_record_ts),
      .record_cft_walk_index  (record_cft_walk_index),
      .cft_record_walk        (cft_record_walk),
      .ctrl_lane_walk_write   (ctrl_lane_walk_write),
      .ctrl_lane_walk_index   (ctrl_lane_walk_index),
      .ctrl_lane_walk_data    (ctrl_lane_walk_data),
      .lane_ctrl_walk_data    (lane_ctrl_walk_data)
  );

  kgl_hitdet u_hitdet (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_lane_cfg             (ctrl_lane_cfg),
      .lane_cfg_hold             (cfg_hold_q),
      .lane_epoch                (epoch_q),
      .ctrl_lane_run             (ctrl_lane_run),
      .ctrl_lane_time_step       (ctrl_lane_time_step),
      .ctrl_lane_commit          (ctrl_lane_commit),
      .lane_ctrl_commit_ack      (lane_ctrl_commit_ack),
      .lane_ctrl_apply           (lane_ctrl_apply),
      .hitdet_ingress_clear      (hitdet_ingress_clear),
      .ingress_hitdet_locked     (ingress_hitdet_locked),
      .mwd_lane_token_s15        (mwd_lane_token_s15),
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
      .hitdet_cft_search_start   (hitdet_cft_search_start),
      .hitdet_cft_search_seq     (hitdet_cft_search_seq),
      .hitdet_cft_search_stop    (hitdet_cft_search_stop),
      .hitdet_record_launch      (hitdet_record_launch),
      .hitdet_record_stuck       (hitdet_record_stuck),
      .hitdet_record_overrange   (hitdet_record_overrange),
      .hitdet_record_pileup      (hitdet_record_pileup),
      .record_hitdet_reject      (record_hitdet_reject),
      .record_hitdet_no_time     (record_hitdet_no_time),
      .record_hitdet_busy        (record_hitdet_busy),
      .lane_ctrl_state           (lane_ctrl_state),
      .lane_ctrl_idle            (lane_ctrl_idle),
      .hitdet_ctrl_arrival       (hitdet_ctrl_arrival),
      .hitdet_ctrl_hit_opened    (hitdet_ctrl_hit_opened),
      .hitdet_ctrl_pileup        (hitdet_ctrl_pileup),
      .hitdet_ctrl_drain_loss    (hitdet_ctrl_drain_loss),
      .hitdet_ctrl_no_time       (hitdet_ctrl_no_time),
      .hitdet_ctrl_dead_time     (hitdet_ctrl_dead_time)
  );

  kgl_hit_record #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_hit_record (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_lane_cfg          (ctrl_lane_cfg),
      .hitdet_record_launch   (hitdet_record_launch),
      .hitdet_record_stuck    (hitdet_record_stuck),
      .hitdet_record_overrange(hitdet_record_overrange),
      .hitdet_record_pileup   (hitdet_record_pileup),
      .shaper_record_energy   (shaper_record_energy),
      .cft_record_found       (cft_record_found),
      .cft_record_over        (cft_record_over),
      .cft_record_fraction    (cft_record_fraction),
      .cft_record_ts          (cft_record_ts),
      .record_cft_walk_index  (record_cft_walk_index),
      .cft_record_walk        (cft_record_walk),
      .record_hitdet_reject   (record_hitdet_reject),
      .record_hitdet_no_time  (record_hitdet_no_time),
      .record_hitdet_busy     (record_hitdet_busy),
      .lane_build_hit_valid   (lane_build_hit_valid),
      .lane_build_hit         (lane_build_hit)
  );

  // Counter strobes, each event once
  always_comb begin
    lane_ctrl_events.arrival = hitdet_ctrl_arrival;
    lane_ctrl_events.hit_opened = hitdet_ctrl_hit_opened;
    lane_ctrl_events.pileup = hitdet_ctrl_pileup;
    lane_ctrl_events.drain_loss = hitdet_ctrl_drain_loss;
    lane_ctrl_events.no_time = hitdet_ctrl_no_time;
    lane_ctrl_events.dead_time = hitdet_ctrl_dead_time;
    lane_ctrl_events.tag_error = ingress_ctrl_tag_error;
    lane_ctrl_events.overrange = ingress_ctrl_overrange;
    lane_ctrl_events.stuck_event = ingress_ctrl_stuck_event;
    lane_ctrl_events.snapshot_drop = snapshot_ctrl_drop;
  end

  kgl_snapshot #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_snapshot (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lane_sample              (lane_sample),
      .lane_tag                 (lane_tag),
      .lane_valid               (lane_valid),
      .ctrl_lane_time_count     (ctrl_lane_time_count),
      .ctrl_lane_cfg            (ctrl_lane_cfg),
      .ctrl_lane_snapshot_enable(ctrl_lane_snapshot_enable),
      .ingress_mwd_token_s4     (ingress_mwd_token_s4),
      .hitdet_cft_search_start  (hitdet_cft_search_start),
      .hitdet_cft_search_seq    (hitdet_cft_search_seq),
      .lane_ctrl_state          (lane_ctrl_state),
      .lane_build_hit_valid     (lane_build_hit_valid),
      .snapshot_ctrl_drop       (snapshot_ctrl_drop),
      .lane_egress_snap_valid   (lane_egress_snap_valid),
      .lane_egress_snap_desc    (lane_egress_snap_desc),
      .egress_lane_snap_pop     (egress_lane_snap_pop),
      .egress_lane_snap_read    (egress_lane_snap_read),
      .egress_lane_snap_address (egress_lane_snap_address),
      .lane_egress_snap_data    (lane_egress_snap_data)
  );

endmodule
