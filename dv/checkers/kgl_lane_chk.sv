// Assertions on the lane outputs
module kgl_lane_chk
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input kgl_count_t ctrl_lane_time_count,
    input logic ctrl_lane_time_step,
    input logic lane_build_hit_valid,
    input kgl_hit_t lane_build_hit,
    input kgl_block_state_e lane_ctrl_state,
    input kgl_lane_events_t lane_ctrl_events,
    input logic ctrl_lane_commit,
    input logic lane_ctrl_commit_ack,
    input logic lane_ctrl_apply,
    input logic lane_ctrl_idle,
    input logic ingress_hitdet_locked,
    input kgl_lane_token_t ingress_mwd_token_s4,
    input kgl_lane_token_t ingress_mwd_token_s5
);

  kgl_time_t last_time_q;
  logic last_valid_q;
  kgl_count_t count_q;
  logic count_valid_q;
  logic locked_q;
  logic taken_q;
  logic count_loaded;
  logic [2:0] overrange_history_q;
  logic [2:0] overrange_event_q;
  logic [2:0] overrange_expected;
  kgl_lane_token_t sample_history_q[CHANNELS-1];
  kgl_lane_token_t sample_recent[CHANNELS];
  kgl_lane_token_t entry_sample;
  kgl_lane_token_t entry_instant_end;

  always_ff @(posedge clk) begin
    count_q <= ctrl_lane_time_count;
    count_valid_q <= rst_n;
  end

  // Lock one cycle back, and a taken commit until its apply
  always_ff @(posedge clk) begin
    locked_q <= ingress_hitdet_locked;
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else if (lane_ctrl_commit_ack) begin
      taken_q <= 1'b1;
    end else if (lane_ctrl_apply) begin
      taken_q <= 1'b0;
    end
  end

  // An accepted sync may load an earlier count, so the order of hits starts
  // again at every strobe that does not bring the next count. A sync that
  // loads the next count looks like a step and keeps the order anyway.
  assign count_loaded = count_valid_q && ctrl_lane_time_step &&
      (ctrl_lane_time_count != count_q + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n || count_loaded) begin
      last_valid_q <= 1'b0;
    end else if (lane_build_hit_valid) begin
      last_valid_q <= 1'b1;
      last_time_q  <= lane_build_hit.time_stamp;
    end
  end

  // Overrange bits of the last three samples, and the strobe one cycle back
  // so that it lines up with the channel-3 sample at s4
  always_ff @(posedge clk) begin
    overrange_event_q <= lane_ctrl_events.overrange;
    if (ingress_mwd_token_s4.kind == TOKEN_SAMPLE) begin
      overrange_history_q <= {overrange_history_q[1:0], ingress_mwd_token_s4.overrange};
    end
  end

  assign overrange_expected =
      ((ingress_mwd_token_s4.kind == TOKEN_SAMPLE) && (ingress_mwd_token_s4.channel == 2'd3)) ?
      3'(overrange_history_q[0]) + 3'(overrange_history_q[1]) + 3'(overrange_history_q[2]) +
      3'(ingress_mwd_token_s4.overrange) : 3'd0;

  // Samples at s5 in this cycle and the last three, the oldest last. The s5
  // token carries the stuck bit of its sample.
  always_ff @(posedge clk) begin
    sample_history_q[0] <= ingress_mwd_token_s5;
    for (int index = 1; index < CHANNELS - 1; index++) begin
      sample_history_q[index] <= sample_history_q[index-1];
    end
  end

  always_comb begin
    sample_recent[0] = ingress_mwd_token_s5;
    for (int index = 1; index < CHANNELS; index++) begin
      sample_recent[index] = sample_history_q[index-1];
    end
  end

  assign entry_sample = sample_recent[CHANNELS-1];
  assign entry_instant_end = sample_recent[entry_sample.channel];

  // Known outputs after reset
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        lane_build_hit_valid,
        lane_ctrl_state,
        lane_ctrl_events,
        lane_ctrl_commit_ack,
        lane_ctrl_apply,
        lane_ctrl_idle
      }
  ));
  a_hit_known :
  assert property (@(posedge clk) disable iff (!rst_n) lane_build_hit_valid |-> !$isunknown(
      lane_build_hit
  ));

  // The step strobe marks every change of the count. A sync may load the
  // value the count already had, so a strobe without a change is legal.
  a_step_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid_q && (ctrl_lane_time_count != count_q) |-> ctrl_lane_time_step);
  a_step_strobe_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ctrl_lane_time_step));

  // The lane takes the step before a new offer as the start of the commit,
  // so an offer may open only in the cycle after the step strobe
  a_commit_offer_after_step :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ctrl_lane_commit
  ) |-> $past(
      ctrl_lane_time_step
  ));

  // Hits of one lane leave in strictly increasing time between two syncs
  a_time_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_build_hit_valid && last_valid_q |-> time_before(
      last_time_q, lane_build_hit.time_stamp
  ));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_state inside {BLOCK_DISABLED, BLOCK_IDLE, BLOCK_BUSY, BLOCK_DRAIN, BLOCK_SETTLE,
                              BLOCK_UNLOCKED});

  // Handshake pulses
  a_apply_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lane_ctrl_apply |=> !lane_ctrl_apply);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_commit_ack |=> !lane_ctrl_commit_ack);
  a_apply_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_apply |-> lane_ctrl_state == BLOCK_DRAIN);

  // A locked lane never takes a commit in drain or settle. A lane that was
  // unlocked at the start step takes it whatever the state shows, because the
  // state follows the port 19 cycles late and can still show the settle or
  // the drain before the lock was lost.
  a_ack_outside_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_commit_ack && locked_q |-> !(lane_ctrl_state inside {BLOCK_DRAIN, BLOCK_SETTLE}));
  a_ack_after_apply :
  assert property (@(posedge clk) disable iff (!rst_n) lane_ctrl_commit_ack |-> !taken_q);

  // A hit opens only where an arrival is counted
  a_open_is_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_events.hit_opened |-> lane_ctrl_events.arrival);

  // OVERRANGE takes the overrange samples of an instant only when its channel
  // 3 completes it, and nothing from an instant cut short
  a_overrange_per_instant :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid_q |-> overrange_event_q == overrange_expected);

  // A stuck entry is strobed four cycles after its own stuck sample at s4,
  // and only when channel 3 of the same instant has followed it there
  a_stuck_entry_completed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_events.stuck_event |-> (entry_sample.kind == TOKEN_SAMPLE) && entry_sample.stuck &&
      (entry_instant_end.kind == TOKEN_SAMPLE) && (entry_instant_end.channel == 2'd3) &&
      (entry_instant_end.seq == entry_sample.seq));

endmodule
