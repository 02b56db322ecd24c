// Assertions on the block state machine: arrival accounting and hold-off
module kgl_hitdet_chk
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input kgl_lane_cfg_t ctrl_lane_cfg,
    input logic run_arrival,
    input logic open_hit,
    input logic pileup_arrival,
    input logic drain_arrival,
    input logic abandon,
    input logic step,
    input logic marker,
    input logic [LENGTH_W-1:0] heff_q,
    input kgl_block_state_e state_q,
    input logic baseline_phase_q,
    input logic shaper_hitdet_base_update,
    input logic [LENGTH_W-1:0] busy_left_q,
    input kgl_lane_token_t block_s18,
    input logic lane_epoch,
    input logic ctrl_lane_time_step,
    input logic apply_q,
    input logic apply_timed_q,
    input logic signed [BALANCE_W-1:0] balance_q,
    input logic [OWED_W-1:0] dead_owed_q,
    input logic tick,
    input logic [TICK_SINCE_W-1:0] marker_ticks_q,
    input logic display_hold_q
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned SINCE_W = 5;

  // The last instant of the old settings reaches the block stage 18 cycles
  // after its channel 3 was received: before the apply cycle for a drain by
  // the time base, and in the cycle after it for a drain by instants
  localparam int unsigned OLD_LAST_TIMED = MARKER_STAGE - 1;
  localparam int unsigned OLD_LAST_INSTANTS = MARKER_STAGE + 1;
  localparam int unsigned OWED_LIMIT = 48;
  localparam logic signed [BALANCE_W-1:0] BALANCE_LIMIT = BALANCE_W'(DRAIN_INSTANTS);

  logic [COUNT_W-1:0] arrivals_q;
  logic [COUNT_W-1:0] opened_q;
  logic [COUNT_W-1:0] pileups_q;
  logic [COUNT_W-1:0] drains_q;
  logic [LENGTH_W-1:0] heff_formula_q;
  logic [LENGTH_W-1:0] heff_expected_q;
  logic [1:0] heff_ready_q;
  logic [SINCE_W-1:0] since_apply_q;
  logic timed_apply_seen_q;
  logic [MARKER_STAGE-1:0] tick_history_q;
  kgl_lane_token_t token_unused;
  kgl_lane_cfg_t cfg_unused;

  function automatic int unsigned clamp(input int unsigned value, input int unsigned low,
                                        input int unsigned high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  function automatic int unsigned heff_formula(
      input int unsigned m1, input int unsigned m2, input logic double_mwd,
      input int unsigned trap_length, input int unsigned cft_delay, input int unsigned gap,
      input int unsigned holdoff);
    int unsigned m;
    int unsigned length;
    int unsigned delay;
    int unsigned longest;
    m = clamp(m1, 2, 32) + (double_mwd ? clamp(m2, 2, 32) : 0);
    length = clamp(trap_length, 2, 32);
    delay = clamp(cft_delay, 1, 8);
    longest = HOLDOFF_MIN;
    if (holdoff > longest) longest = holdoff;
    if (gap + length + 1 > longest) longest = gap + length + 1;
    if (m + delay + 1 > longest) longest = m + delay + 1;
    return (longest > HOLDOFF_MAX) ? HOLDOFF_MAX : longest;
  endfunction

  // Running totals of arrival outcomes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrivals_q <= '0;
      opened_q <= '0;
      pileups_q <= '0;
      drains_q <= '0;
      heff_ready_q <= '0;
    end else begin
      arrivals_q <= arrivals_q + COUNT_W'(run_arrival);
      opened_q <= opened_q + COUNT_W'(open_hit);
      pileups_q <= pileups_q + COUNT_W'(pileup_arrival);
      drains_q <= drains_q + COUNT_W'(drain_arrival);
      heff_ready_q <= {heff_ready_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    heff_expected_q <= heff_formula_q;
    heff_formula_q <= LENGTH_W'(heff_formula(
        32'(ctrl_lane_cfg.m1),
        32'(ctrl_lane_cfg.m2),
        ctrl_lane_cfg.double_mwd,
        32'(ctrl_lane_cfg.trap_length),
        32'(ctrl_lane_cfg.cft_delay),
        32'(ctrl_lane_cfg.gap),
        32'(ctrl_lane_cfg.holdoff)
    ));
  end

  // Only the hold-off fields are checked here
  assign cfg_unused = ctrl_lane_cfg;
  assign token_unused = block_s18;

  // Cycles since the last apply, and its kind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_apply_q <= '1;
      timed_apply_seen_q <= 1'b0;
    end else if (apply_q) begin
      since_apply_q <= SINCE_W'(1);
      timed_apply_seen_q <= apply_timed_q;
    end else if (since_apply_q != '1) begin
      since_apply_q <= since_apply_q + 1'b1;
    end
  end

  // Steps of the last 18 cycles, the port cycles a marker drain looks back on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_history_q <= '0;
    end else begin
      tick_history_q <= {tick_history_q[MARKER_STAGE-2:0], tick};
    end
  end

  // Every arrival has exactly one outcome
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) run_arrival |-> $onehot(
      {open_hit, pileup_arrival, drain_arrival}
  ));
  a_outcome_needs_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      (open_hit || pileup_arrival || drain_arrival) |-> run_arrival);
  a_accounting :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrivals_q == opened_q + pileups_q + drains_q);
  a_abandon_busy :
  assert property (@(posedge clk) disable iff (!rst_n) abandon |-> state_q == BLOCK_BUSY);

  // Effective hold-off, two cycles behind the configuration
  a_heff_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      heff_q >= LENGTH_W'(HOLDOFF_MIN) && heff_q <= LENGTH_W'(HOLDOFF_MAX));
  a_heff_formula :
  assert property (@(posedge clk) disable iff (!rst_n) heff_ready_q[1] |-> heff_q == heff_expected_q);
  a_busy_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == BLOCK_BUSY |-> busy_left_q != '0 && busy_left_q < LENGTH_W'(HOLDOFF_MAX));

  // A drain by the time base applies in the cycle of its last step
  a_timed_apply_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_q && apply_timed_q |-> ctrl_lane_time_step);

  // Every sample from the apply cycle on is handled with the new settings, so
  // an instant that straddles the apply never reaches the block stage
  a_old_instant_before_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && (block_s18.epoch != lane_epoch) |->
      since_apply_q <= SINCE_W'(timed_apply_seen_q ? OLD_LAST_TIMED : OLD_LAST_INSTANTS));

  // Dead time of a drain by the time base: the balance of instants against
  // steps stays within one drain, and the owed strobes never wrap
  a_balance_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      balance_q >= -BALANCE_LIMIT && balance_q <= BALANCE_LIMIT);
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dead_owed_q < OWED_W'(OWED_LIMIT));

  // A drain started by a marker takes every step since the marker's port
  // cycle, however a sync has moved them
  a_marker_ticks :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_ticks_q == TICK_SINCE_W'($countones(tick_history_q)));

  // One block event per cycle, and the end of settle never meets a step. A
  // marker can meet it (a lock lost in slot 1 of the next instant), and then
  // the marker wins, so the block never shows idle.
  a_step_or_marker :
  assert property (@(posedge clk) disable iff (!rst_n) !(step && marker));
  a_settle_end_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      shaper_hitdet_base_update && state_q == BLOCK_SETTLE && baseline_phase_q |-> !step);
  a_settle_end_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      shaper_hitdet_base_update && state_q == BLOCK_SETTLE && baseline_phase_q && marker |=>
      state_q != BLOCK_IDLE);

  // A held state stays on show only until the marker of the abandoned
  // instant, which reaches the block stage within four cycles, before any step
  a_display_hold_marker :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(display_hold_q) |-> ##[0:3] marker);
  a_display_hold_no_step :
  assert property (@(posedge clk) disable iff (!rst_n) display_hold_q |-> !step);

endmodule
