// Block state machine of the lane.
// Once per instant, after channel 3, it gives every arrival its one outcome,
// runs the protection interval, hold-off, commit, drain and settle, and
// starts the energy pick and the CFT search of a new hit. At a + Heff it
// hands the hit with its flags to the record pipeline.
module kgl_hitdet
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration and run state
    input kgl_lane_cfg_t ctrl_lane_cfg,
    input kgl_lane_cfg_t lane_cfg_hold,
    input logic lane_epoch,
    input logic ctrl_lane_run,
    input logic ctrl_lane_time_step,

    // Commit handshake
    input  logic ctrl_lane_commit,
    output logic lane_ctrl_commit_ack,
    output logic lane_ctrl_apply,
    output logic hitdet_ingress_clear,
    input  logic ingress_hitdet_locked,

    // Instant tokens, arrivals and channel triggers
    input kgl_lane_token_t mwd_lane_token_s15,
    input logic mwd_hitdet_marker_s14,
    input logic arrival_hitdet_arrival_s17,
    input logic shaper_lane_over_s16,

    // Baseline and energy pick
    output logic hitdet_shaper_step,
    output logic hitdet_shaper_clear,
    output logic hitdet_shaper_window,
    output logic hitdet_shaper_quiet,
    input logic shaper_hitdet_base_update,
    output logic hitdet_shaper_pick_start,
    output logic [SEQ_W-1:0] hitdet_shaper_pick_seq,

    // CFT search
    output logic hitdet_cft_search_start,
    output logic [SEQ_W-1:0] hitdet_cft_search_seq,
    output logic hitdet_cft_search_stop,

    // Hit record
    output logic hitdet_record_launch,
    output logic [CHANNELS-1:0] hitdet_record_stuck,
    output logic hitdet_record_overrange,
    output logic hitdet_record_pileup,
    input logic record_hitdet_reject,
    input logic record_hitdet_no_time,
    input logic record_hitdet_busy,

    // Status, events and hits
    output kgl_block_state_e lane_ctrl_state,
    output logic lane_ctrl_idle,
    output logic hitdet_ctrl_arrival,
    output logic hitdet_ctrl_hit_opened,
    output logic hitdet_ctrl_pileup,
    output logic hitdet_ctrl_drain_loss,
    output logic hitdet_ctrl_no_time,
    output logic hitdet_ctrl_dead_time
);

  localparam int unsigned LEAVE_W = 3;
  localparam logic [LEAVE_W-1:0] LEAVE_DELAY = 3'd4;
  localparam int unsigned SHOW_W = 5;
  localparam int unsigned LINE_DEPTH = MARKER_STAGE - 2;
  localparam int unsigned HELD_W = 5;

  // A drain taken without a lock shows on the state when a marker sent at
  // its first time base step would reach the block stage
  localparam logic [SHOW_W-1:0] DRAIN_SHOW_DELAY = SHOW_W'(MARKER_STAGE);

  // A time base step, with the run bit and the lock after its port cycle
  typedef struct packed {
    logic tick;
    logic run;
    logic locked;
    logic lost;
    logic counted;
    logic apply;
  } step_entry_t;

  typedef enum logic [1:0] {
    COMMIT_NONE = 2'd0,
    COMMIT_WAIT = 2'd1,
    COMMIT_HIT  = 2'd2
  } commit_state_e;

  // Instant gather at s15
  kgl_lane_token_t token_s16;
  logic [CHANNELS-1:0] stuck_gather_q;
  logic overrange_gather_q;
  logic over_gather_q;

  // Block pipeline, one entry per instant or lock marker
  kgl_lane_token_t block_s16;
  kgl_lane_token_t block_s17;
  kgl_lane_token_t block_s18;
  logic [CHANNELS-1:0] stuck_s17;
  logic [CHANNELS-1:0] stuck_s18;
  logic overrange_s17;
  logic overrange_s18;
  logic over_s18;
  logic arrival_s18;

  // Derived lengths
  logic [SPAN_W-1:0] span;
  logic [SPAN_W-1:0] protect_live;
  logic [LENGTH_W-1:0] holdoff;
  logic [LENGTH_W-1:0] holdoff_candidate_q;
  logic [LENGTH_W-1:0] gap_candidate_q;
  logic [LENGTH_W-1:0] protect_candidate_q;
  logic [LENGTH_W-1:0] heff_q;
  logic [LENGTH_W-1:0] fill_q;
  logic [SPAN_W-1:0] pick_offset_q;
  logic [SPAN_W-1:0] protect_live_q;
  logic [SPAN_W-1:0] protect_hold_q;

  // State machine
  kgl_block_state_e state_q;
  kgl_block_state_e state_now;
  logic baseline_phase_q;
  logic baseline_now;
  logic windows_q;
  logic windows_now;
  logic [LENGTH_W-1:0] fill_left_q;
  logic [LENGTH_W-1:0] fill_now;
  logic [LENGTH_W-1:0] busy_left_q;
  logic [SPAN_W-1:0] protect_q;
  commit_state_e commit_q;
  logic [COMMIT_WAIT_W-1:0] commit_wait_q;
  logic apply_done_q;
  logic drain_timed_q;
  logic [TIMER_W-1:0] timer_q;
  logic timed_q;
  logic [TICK_COUNT_W-1:0] drain_ticks_q;
  logic show_armed_q;
  logic [SHOW_W-1:0] show_q;
  logic apply_q;
  logic apply_timed_q;
  logic ack_q;
  logic [2:0] clear_delay_q;
  logic [LEAVE_W-1:0] leave_q;

  // Time base steps
  logic [1:0] tick_phase_q;
  logic [1:0] tick_phase;
  logic tick;
  logic [1:0] tick_past_q;
  logic [1:0] run_past_q;
  logic [TICK_SINCE_W-1:0] ack_ticks_q;
  logic [TICK_SINCE_W-1:0] marker_ticks_q;
  logic [TICK_SINCE_W-1:0] start_ticks;

  // Steps of a drain by the time base, lined up with the block stage
  step_entry_t step_entry;
  step_entry_t step_line_q[LINE_DEPTH];
  step_entry_t step_block;
  logic timed_block_q;
  logic timed_block;
  logic instants_block_q;
  logic instants_block;
  logic [TICK_SINCE_W-1:0] skip_ticks_q;
  logic [TICK_SINCE_W-1:0] skip_now;
  logic line_tick;
  logic dead_line;
  logic held_line;
  logic timed_instant;
  logic signed [BALANCE_W-1:0] balance_q;
  logic signed [BALANCE_W-1:0] balance_base;
  logic signed [BALANCE_W-1:0] balance_raised;
  logic raise;
  logic [OWED_W-1:0] raise_steps;

  // Lock at the start step
  logic start_check;
  logic start_steady_q;
  logic start_steady;
  logic start_drain_free;
  logic [HELD_W-1:0] lock_held_q;

  logic step;
  logic marker;
  logic fresh;
  logic show_now;
  kgl_block_state_e state_block;
  logic settle_entry;
  kgl_block_state_e state_settle;
  logic decide;
  logic drain_now;
  logic drain_after_hit;
  logic protected_now;
  logic run_arrival;
  logic pileup_arrival;
  logic drain_arrival;
  logic open_hit;
  logic quiet;
  logic dead_step;
  logic dead_unlocked;
  logic lost_tick;
  logic [TICK_SINCE_W-1:0] lost_ticks_q;
  logic [OWED_W-1:0] dead_owed_q;
  logic [OWED_W-1:0] dead_total;
  logic dead_emit;
  logic accept_step;
  logic accept_unlocked;
  logic last_busy;
  logic abandon;
  logic abandon_leaving;
  logic start_step_drain;
  logic start_marker_drain;
  logic timed_tick;
  logic timed_apply;

  // Open hit
  logic [SEQ_W-1:0] hit_seq_q;
  logic hit_pileup_q;
  logic hit_overrange_q;
  logic [CHANNELS-1:0] hit_stuck_q;
  logic in_pick_range;

  logic recount_pending_q;
  logic recount_due;
  logic pileup_step;

  kgl_lane_cfg_t cfg_unused;
  kgl_lane_token_t token_unused;
  logic lost_leaving;

  // Events
  logic arrival_event_q;
  logic opened_event_q;
  logic pileup_event_q;
  logic drain_event_q;
  logic no_time_event_q;
  logic dead_event_q;

  // Status display
  logic marker_s15;
  logic marker_s16;
  logic marker_s17;
  logic display_hold;
  logic display_hold_q;
  kgl_block_state_e display_state_q;

  // Instant gather: stuck and overrange of all four channels
  always_ff @(posedge clk) begin
    if (mwd_lane_token_s15.kind == TOKEN_SAMPLE) begin
      if (mwd_lane_token_s15.channel == '0) begin
        overrange_gather_q <= mwd_lane_token_s15.overrange;
      end else begin
        overrange_gather_q <= overrange_gather_q || mwd_lane_token_s15.overrange;
      end
      stuck_gather_q[mwd_lane_token_s15.channel] <= mwd_lane_token_s15.stuck;
    end
    if (token_s16.kind == TOKEN_SAMPLE) begin
      over_gather_q <= shaper_lane_over_s16 || ((token_s16.channel != '0) && over_gather_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_s16 <= '0;
      block_s16 <= '0;
      block_s17 <= '0;
      block_s18 <= '0;
    end else begin
      token_s16 <= mwd_lane_token_s15;
      block_s16 <= mwd_lane_token_s15;
      if ((mwd_lane_token_s15.kind == TOKEN_SAMPLE) && (mwd_lane_token_s15.channel != 2'd3)) begin
        block_s16.kind <= TOKEN_NONE;
      end
      block_s17 <= block_s16;
      block_s18 <= block_s17;
    end
  end

  always_ff @(posedge clk) begin
    if (block_s16.kind == TOKEN_SAMPLE) begin
      stuck_s17 <= stuck_gather_q;
      overrange_s17 <= overrange_gather_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_s18 <= 1'b0;
    end else if (block_s17.kind == TOKEN_SAMPLE) begin
      arrival_s18 <= arrival_hitdet_arrival_s17;
    end
  end

  always_ff @(posedge clk) begin
    if (block_s17.kind == TOKEN_SAMPLE) begin
      stuck_s18 <= stuck_s17;
      overrange_s18 <= overrange_s17;
      over_s18 <= over_gather_q;
    end
  end

  // Lengths from the active configuration
  assign span = mwd_span(ctrl_lane_cfg.m1, ctrl_lane_cfg.m2, ctrl_lane_cfg.double_mwd);
  assign protect_live = span + SPAN_W'(delay_clamp(ctrl_lane_cfg.cft_delay));

  // Heff takes two cycles: the candidates are registered ahead of the maximum
  // to keep the clamps, adds and compares out of one stage
  always_comb begin
    holdoff = LENGTH_W'(HOLDOFF_MIN);
    if (holdoff_candidate_q > holdoff) begin
      holdoff = holdoff_candidate_q;
    end
    if (gap_candidate_q > holdoff) begin
      holdoff = gap_candidate_q;
    end
    if (protect_candidate_q > holdoff) begin
      holdoff = protect_candidate_q;
    end
    if (holdoff > LENGTH_W'(HOLDOFF_MAX)) begin
      holdoff = LENGTH_W'(HOLDOFF_MAX);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_candidate_q <= LENGTH_W'(HOLDOFF_MIN);
      gap_candidate_q <= LENGTH_W'(HOLDOFF_MIN);
      protect_candidate_q <= LENGTH_W'(HOLDOFF_MIN);
      heff_q <= LENGTH_W'(HOLDOFF_MIN);
      fill_q <= '0;
      pick_offset_q <= '0;
      protect_live_q <= '0;
      protect_hold_q <= '0;
    end else begin
      holdoff_candidate_q <= LENGTH_W'(ctrl_lane_cfg.holdoff);
      gap_candidate_q <= LENGTH_W'(ctrl_lane_cfg.gap) + LENGTH_W'(window_clamp(
          ctrl_lane_cfg.trap_length
      )) + 1'b1;
      protect_candidate_q <= LENGTH_W'(protect_live) + 1'b1;
      heff_q <= holdoff;
      fill_q <= LENGTH_W'(span) + LENGTH_W'(window_clamp(
          ctrl_lane_cfg.trap_length
      )) + LENGTH_W'(delay_clamp(
          ctrl_lane_cfg.cft_delay
      ));
      pick_offset_q <= SPAN_W'(ctrl_lane_cfg.gap) + SPAN_W'(window_clamp(
          ctrl_lane_cfg.trap_length
      ));
      protect_live_q <= protect_live;
      if (apply_q) begin
        protect_hold_q <= protect_live_q;
      end
    end
  end

  // Time base steps. The strobe comes in the cycle after a step, when the
  // count has its new value, so the step of this cycle is predicted from the
  // phase of the last one.
  always_comb begin
    tick_phase = tick_phase_q + 1'b1;
    if (ctrl_lane_time_step) begin
      tick_phase = 2'd1;
    end
  end

  assign tick = tick_phase == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_phase_q <= '0;
      tick_past_q  <= '0;
      run_past_q   <= '0;
    end else begin
      tick_phase_q <= tick_phase;
      tick_past_q  <= {tick_past_q[0], tick};
      run_past_q   <= {run_past_q[0], ctrl_lane_run};
    end
  end

  // Steps from the port cycle of the marker at the block stage up to the last
  // cycle, that is the steps in the line and in tick_past_q. We count them as
  // they enter and leave, not from the phase, because an accepted sync can
  // move the steps inside those 18 cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_ticks_q <= '0;
    end else begin
      marker_ticks_q <= marker_ticks_q + TICK_SINCE_W'(tick) - TICK_SINCE_W'(step_block.tick);
    end
  end

  // Lock at the start step. The lock after the port cycle of a predicted step
  // shows here two cycles later, the first cycle in which a commit started at
  // that step is offered. The block stage runs 19 cycles behind the port, so a
  // lane that locked again within the last 31 cycles can still show instants
  // from before that clear there. We let it refuse the commit, which changes
  // nothing later on, because a relock keeps the block in settle for at least
  // 9 instants.
  assign start_check = tick_past_q[1];
  assign start_steady = start_check ? (ingress_hitdet_locked && (lock_held_q == '1)) :
      start_steady_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_held_q <= '0;
      start_steady_q <= 1'b0;
    end else begin
      if (!ingress_hitdet_locked) begin
        lock_held_q <= '0;
      end else if (lock_held_q != '1) begin
        lock_held_q <= lock_held_q + 1'b1;
      end
      if (start_check) begin
        start_steady_q <= start_steady;
      end
    end
  end

  // Block step
  assign step = block_s18.kind == TOKEN_SAMPLE;
  assign marker = (block_s18.kind == TOKEN_ERROR) || (block_s18.kind == TOKEN_UNLOCK) ||
      (block_s18.kind == TOKEN_DISABLE);
  assign fresh = block_s18.age == '0;

  // A drain by the time base shows from the cycle after show_now. A relock in
  // the start step cycle brings its first instant here in exactly that cycle,
  // and the instant belongs to the drain, not to a settle.
  assign show_now = show_q == SHOW_W'(1);
  assign state_block = show_now ? BLOCK_DRAIN : state_q;

  // A fresh instant ends a drain only when it is the one the apply started.
  // One from before the apply is a drain instant.
  assign settle_entry = step && fresh && (state_block != BLOCK_DISABLED) &&
      ((state_block != BLOCK_DRAIN) || (apply_done_q && (block_s18.epoch == lane_epoch)));
  assign state_settle = settle_entry ? BLOCK_SETTLE : state_block;

  // The commit is decided at the instant the controller took it in, and an
  // idle block drains from that instant on
  assign decide = step && (commit_q == COMMIT_WAIT) && (commit_wait_q == '0);
  assign drain_now = decide && (state_settle == BLOCK_IDLE);
  assign state_now = drain_now ? BLOCK_DRAIN : state_settle;
  assign baseline_now = !settle_entry && baseline_phase_q;
  assign windows_now = !settle_entry && windows_q;
  assign fill_now = settle_entry ? fill_q : fill_left_q;
  assign protected_now = protect_q != '0;

  // Arrival outcomes, in the specified order
  assign run_arrival = step && arrival_s18 && block_s18.run &&
      (state_now != BLOCK_DISABLED) && (state_now != BLOCK_UNLOCKED);
  assign pileup_arrival = run_arrival &&
      ((state_now == BLOCK_BUSY) || ((state_now == BLOCK_IDLE) && protected_now));
  assign drain_arrival = run_arrival && ((state_now == BLOCK_DRAIN) || (state_now == BLOCK_SETTLE));
  assign open_hit = run_arrival && (state_now == BLOCK_IDLE) && !protected_now;

  assign quiet = ((state_now == BLOCK_IDLE) || ((state_now == BLOCK_SETTLE) && baseline_now)) &&
      !arrival_s18 && !protected_now && !over_s18;

  // Dead time: instants of the run, and time base steps of the run in a drain
  // while unlocked. A step is compared with the lock state after the same
  // port cycle, which the ingress shows two cycles later.
  assign dead_step = step && block_s18.run && ((state_now == BLOCK_BUSY) ||
      (state_now == BLOCK_SETTLE) || (state_now == BLOCK_DRAIN));
  assign dead_unlocked = tick_past_q[1] && run_past_q[1] && !ingress_hitdet_locked &&
      (state_q == BLOCK_DRAIN) && !drain_timed_q && !apply_done_q;

  // Steps of the run after a lost lock that come before the block step of the
  // instant that starts the drain. They are owed when that drain starts, even
  // after a relock, because the line holds only steps that follow the instant.
  assign lost_tick = tick_past_q[1] && run_past_q[1] && !ingress_hitdet_locked &&
      (state_q != BLOCK_DRAIN);

  // Each step of a drain by the time base reaches the block stage together
  // with a marker from its port cycle, so steps, instants and lock losses are
  // taken there in port order. A drain started by a marker also takes the
  // steps still in the line, less the ones before the acknowledge.
  assign step_entry = '{
          tick: tick_past_q[1],
          run: run_past_q[1],
          locked: ingress_hitdet_locked,
          lost: lost_tick,
          counted: dead_unlocked,
          apply: clear_delay_q[1]
      };
  assign step_block = step_line_q[LINE_DEPTH-1];
  assign lost_leaving = step_block.lost;

  // Steps owed after a lost lock are marked counted when the drain by instants
  // takes them. lost_ticks_q counts the lost steps in the line, so the mark
  // also clears lost.
  function automatic step_entry_t line_update(input step_entry_t entry);
    step_entry_t updated = entry;
    if (start_step_drain && entry.lost) begin
      updated.counted = 1'b1;
      updated.lost = 1'b0;
    end
    return updated;
  endfunction
  assign timed_block = timed_block_q && !step_block.apply;
  assign instants_block = instants_block_q && !step_block.apply;
  assign skip_now = start_marker_drain ?
      (marker_ticks_q - start_ticks + TICK_SINCE_W'(tick && ack_q)) : skip_ticks_q;
  assign line_tick = step_block.tick && (timed_block || show_now || start_marker_drain) &&
      (skip_now == '0) && !step_block.counted;
  assign dead_line = line_tick && step_block.run && !step_block.locked;
  assign held_line = line_tick && step_block.run && step_block.locked;

  // While the lane is locked in such a drain its instants count instead of
  // its steps. The balance is the dead time of the drain less its steps of
  // the run, and a lock lost again raises the dead time to those steps.
  assign timed_instant = dead_step && (state_now == BLOCK_DRAIN) &&
      (timed_block || show_now || start_marker_drain);
  assign balance_base = (show_now || start_marker_drain) ? '0 : balance_q;
  assign raise = (block_s18.kind == TOKEN_ERROR) && timed_block && (balance_base < 0);
  assign balance_raised = raise ? '0 : balance_base;
  assign raise_steps = raise ? OWED_W'(-balance_base) : '0;

  // One strobe per cycle, the rest owed for the next free cycles
  assign dead_total = dead_owed_q + OWED_W'(dead_step) + OWED_W'(dead_unlocked) +
      OWED_W'(dead_line) + raise_steps +
      (start_step_drain ? OWED_W'(lost_ticks_q) + OWED_W'(lost_tick) : '0);
  assign dead_emit = dead_total != '0;

  // Commit handshake. A lane locked at the start step decides at a block
  // step. Any other lane takes the commit in the first cycle it is offered,
  // unless a drain was still running at the start step (an apply in the
  // cycle of the check came after it).
  assign start_drain_free = !timed_q && !show_armed_q && (show_q == '0) &&
      ((state_q != BLOCK_DRAIN) || (apply_done_q && !apply_q));
  assign accept_step = step && ctrl_lane_commit && (commit_q == COMMIT_NONE) && start_steady &&
      ((state_now == BLOCK_IDLE) || (state_now == BLOCK_BUSY));
  assign accept_unlocked = start_check && ctrl_lane_commit && (commit_q == COMMIT_NONE) &&
      !ingress_hitdet_locked && start_drain_free;
  assign last_busy = step && (state_now == BLOCK_BUSY) && (busy_left_q == LENGTH_W'(1));
  assign drain_after_hit = (commit_q == COMMIT_HIT) || (decide && (state_settle == BLOCK_BUSY));
  assign abandon = (block_s18.kind == TOKEN_ERROR) && (state_q == BLOCK_BUSY);
  assign abandon_leaving = (block_s18.kind == TOKEN_ERROR) && (leave_q != '0);
  assign start_step_drain = drain_now || (last_busy && drain_after_hit);
  assign start_marker_drain = marker &&
      ((commit_q != COMMIT_NONE) || (abandon_leaving && (state_q == BLOCK_DRAIN)));
  assign start_ticks = (commit_q != COMMIT_WAIT) ? marker_ticks_q :
      (ack_q ? '0 : ((ack_ticks_q < marker_ticks_q) ? ack_ticks_q : marker_ticks_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < int'(LINE_DEPTH); stage++) begin
        step_line_q[stage] <= '0;
      end
      timed_block_q <= 1'b0;
      instants_block_q <= 1'b0;
      skip_ticks_q <= '0;
      balance_q <= '0;
    end else begin
      step_line_q[0] <= line_update(step_entry);
      for (int stage = 1; stage < int'(LINE_DEPTH); stage++) begin
        step_line_q[stage] <= line_update(step_line_q[stage-1]);
      end
      if (show_now || start_marker_drain) begin
        timed_block_q <= 1'b1;
      end else if (step_block.apply) begin
        timed_block_q <= 1'b0;
      end
      if (start_step_drain) begin
        instants_block_q <= 1'b1;
      end else if (step_block.apply) begin
        instants_block_q <= 1'b0;
      end
      skip_ticks_q <= skip_now - TICK_SINCE_W'(step_block.tick && (skip_now != '0));
      balance_q <= balance_raised + BALANCE_W'(timed_instant) - BALANCE_W'(held_line);
    end
  end

  assign timed_tick = timed_q && tick && !ack_q;
  assign timed_apply = timed_tick && (drain_ticks_q == TICK_COUNT_W'(DRAIN_INSTANTS - 1));
  assign in_pick_range = (block_s18.seq - hit_seq_q) <= SEQ_W'(pick_offset_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BLOCK_DISABLED;
      baseline_phase_q <= 1'b0;
      windows_q <= 1'b0;
      fill_left_q <= '0;
      busy_left_q <= '0;
      protect_q <= '0;
      commit_q <= COMMIT_NONE;
      commit_wait_q <= '0;
      apply_done_q <= 1'b0;
      drain_timed_q <= 1'b0;
      timer_q <= '0;
      timed_q <= 1'b0;
      drain_ticks_q <= '0;
      show_armed_q <= 1'b0;
      show_q <= '0;
      ack_ticks_q <= '0;
      dead_owed_q <= '0;
      lost_ticks_q <= '0;
      apply_q <= 1'b0;
      apply_timed_q <= 1'b0;
      ack_q <= 1'b0;
      clear_delay_q <= '0;
      leave_q <= '0;
      hit_pileup_q <= 1'b0;
      hit_overrange_q <= 1'b0;
      hit_stuck_q <= '0;
    end else begin
      ack_q <= accept_step || accept_unlocked;
      clear_delay_q <= {clear_delay_q[1:0], apply_q};

      // Apply at the end of the step timer or at the last time base step
      apply_q <= (timer_q == TIMER_W'(1)) || timed_apply;
      if (timer_q != '0) begin
        timer_q <= timer_q - 1'b1;
      end
      if ((timer_q == TIMER_W'(1)) || timed_apply) begin
        apply_done_q  <= 1'b1;
        apply_timed_q <= timed_apply;
      end
      if (timed_tick) begin
        drain_ticks_q <= drain_ticks_q + 1'b1;
      end
      if (timed_apply) begin
        timed_q <= 1'b0;
      end

      // Steps after the acknowledge cycle
      if (ack_q) begin
        ack_ticks_q <= '0;
      end else if (tick && (ack_ticks_q != '1)) begin
        ack_ticks_q <= ack_ticks_q + 1'b1;
      end

      // A drain taken without a lock shows from its first time base step on
      if (timed_tick && show_armed_q) begin
        show_armed_q <= 1'b0;
        show_q <= DRAIN_SHOW_DELAY;
      end else if (show_q != '0) begin
        show_q <= show_q - 1'b1;
      end
      if (show_now) begin
        state_q <= BLOCK_DRAIN;
      end

      // Dead time
      dead_owed_q <= dead_total - OWED_W'(dead_emit);
      if (start_step_drain) begin
        lost_ticks_q <= '0;
      end else begin
        lost_ticks_q <= lost_ticks_q + TICK_SINCE_W'(lost_tick) - TICK_SINCE_W'(lost_leaving);
      end

      // Hit record launch, at the step of instant a + Heff. A tag error
      // inside that instant still abandons the hit.
      if (abandon_leaving) begin
        leave_q <= '0;
      end else if (leave_q != '0) begin
        leave_q <= leave_q - 1'b1;
      end

      if (marker) begin
        unique case (block_s18.kind)
          // A lock lost in a drain shows only from the apply cycle on at the
          // port. The marker comes 18 cycles after its port cycle, so a loss
          // just before the apply would find apply_done_q already set.
          TOKEN_ERROR: begin
            if ((state_block != BLOCK_DRAIN) ||
                (apply_done_q && !timed_block && !instants_block)) begin
              state_q <= BLOCK_UNLOCKED;
              apply_done_q <= 1'b0;
            end
          end
          TOKEN_UNLOCK: begin
            state_q <= BLOCK_UNLOCKED;
            apply_done_q <= 1'b0;
          end
          default: begin
            state_q <= BLOCK_DISABLED;
            apply_done_q <= 1'b0;
          end
        endcase
      end else if (step) begin
        if (arrival_s18) begin
          protect_q <= (block_s18.epoch == lane_epoch) ? protect_live_q : protect_hold_q;
        end else if (protected_now) begin
          protect_q <= protect_q - 1'b1;
        end
        if (accept_step) begin
          commit_q <= COMMIT_WAIT;
          commit_wait_q <= COMMIT_WAIT_W'(COMMIT_DECIDE_STEPS - 1);
        end else if ((commit_q == COMMIT_WAIT) && (commit_wait_q != '0)) begin
          commit_wait_q <= commit_wait_q - 1'b1;
        end
        if (decide && (state_settle == BLOCK_BUSY)) begin
          commit_q <= COMMIT_HIT;
        end
        unique case (state_now)
          BLOCK_IDLE: begin
            if (open_hit) begin
              state_q <= BLOCK_BUSY;
              busy_left_q <= heff_q - 1'b1;
              hit_pileup_q <= 1'b0;
              hit_overrange_q <= overrange_s18;
              hit_stuck_q <= stuck_s18;
            end
          end
          BLOCK_BUSY: begin
            busy_left_q <= busy_left_q - 1'b1;
            if (pileup_arrival) begin
              hit_pileup_q <= 1'b1;
            end
            if (in_pick_range && overrange_s18) begin
              hit_overrange_q <= 1'b1;
            end
            if (last_busy) begin
              state_q <= BLOCK_IDLE;
              leave_q <= LEAVE_DELAY;
            end
          end
          BLOCK_SETTLE: begin
            state_q <= BLOCK_SETTLE;
            if (settle_entry) begin
              baseline_phase_q <= 1'b0;
              windows_q <= 1'b0;
            end
            if (!baseline_now) begin
              fill_left_q <= fill_now - 1'b1;
              if (fill_now == LENGTH_W'(1)) begin
                baseline_phase_q <= 1'b1;
                windows_q <= 1'b1;
              end
            end
          end
          default: begin
          end
        endcase
      end else if (shaper_hitdet_base_update && (state_q == BLOCK_SETTLE) && baseline_phase_q) begin
        state_q <= BLOCK_IDLE;
      end

      // Drain starts, after the state updates above. A commit that meets a
      // tag error drains by time base steps, counted from the later of the
      // acknowledge and the port cycle of the error. That includes a drain
      // that was to start with the instant the error broke.
      if (start_step_drain) begin
        state_q <= BLOCK_DRAIN;
        timer_q <= drain_now ? TIMER_W'(DRAIN_NOW_DELAY) : TIMER_W'(DRAIN_NEXT_DELAY);
        drain_timed_q <= 1'b0;
        apply_done_q <= 1'b0;
        commit_q <= COMMIT_NONE;
      end else if (start_marker_drain) begin
        state_q <= BLOCK_DRAIN;
        timer_q <= '0;
        timed_q <= 1'b1;
        drain_ticks_q <= TICK_COUNT_W'(start_ticks) + TICK_COUNT_W'(tick && !ack_q);
        drain_timed_q <= 1'b1;
        apply_done_q <= 1'b0;
        commit_q <= COMMIT_NONE;
      end else if (accept_unlocked) begin
        timed_q <= 1'b1;
        drain_ticks_q <= '0;
        show_armed_q <= 1'b1;
        drain_timed_q <= 1'b1;
        apply_done_q <= 1'b0;
      end
    end
  end

  // Pick and search of a new hit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hitdet_shaper_pick_start <= 1'b0;
      hitdet_cft_search_start <= 1'b0;
      hitdet_cft_search_stop <= 1'b0;
      hitdet_shaper_step <= 1'b0;
      hitdet_shaper_clear <= 1'b0;
      hitdet_shaper_window <= 1'b0;
      hitdet_shaper_quiet <= 1'b0;
    end else begin
      hitdet_shaper_pick_start <= open_hit;
      hitdet_cft_search_start <= open_hit;
      hitdet_cft_search_stop <= abandon;
      hitdet_shaper_step <= step;
      hitdet_shaper_clear <= settle_entry;
      hitdet_shaper_window <= windows_now;
      hitdet_shaper_quiet <= quiet;
    end
  end

  always_ff @(posedge clk) begin
    if (open_hit) begin
      hit_seq_q <= block_s18.seq;
      hitdet_cft_search_seq <= block_s18.seq;
      hitdet_shaper_pick_seq <= block_s18.seq + SEQ_W'(pick_offset_q);
    end
  end

  // Hit record launch, after the flags of instant a + Heff - 1 are in
  assign hitdet_record_launch = (leave_q == LEAVE_W'(1)) && !abandon_leaving;
  assign hitdet_record_stuck = hit_stuck_q;
  assign hitdet_record_overrange = hit_overrange_q;
  assign hitdet_record_pileup = hit_pileup_q;

  // Events. A reject recount that meets a pile-up arrival waits one cycle.
  assign pileup_step = step && pileup_arrival;
  assign recount_due = record_hitdet_reject || recount_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_event_q <= 1'b0;
      opened_event_q <= 1'b0;
      pileup_event_q <= 1'b0;
      drain_event_q <= 1'b0;
      no_time_event_q <= 1'b0;
      dead_event_q <= 1'b0;
      recount_pending_q <= 1'b0;
    end else begin
      arrival_event_q <= run_arrival;
      opened_event_q <= open_hit;
      pileup_event_q <= pileup_step || recount_due;
      recount_pending_q <= pileup_step && recount_due;
      drain_event_q <= drain_arrival || abandon || abandon_leaving;
      no_time_event_q <= record_hitdet_no_time;
      dead_event_q <= dead_emit;
    end
  end

  assign hitdet_ctrl_arrival = arrival_event_q;
  assign hitdet_ctrl_hit_opened = opened_event_q;
  assign hitdet_ctrl_pileup = pileup_event_q;
  assign hitdet_ctrl_drain_loss = drain_event_q;
  assign hitdet_ctrl_no_time = no_time_event_q;
  assign hitdet_ctrl_dead_time = dead_event_q;

  // The step decides the state of the next instant, and the baseline update
  // that of the instant after its own, before all of that instant is in. A
  // marker among its samples abandons it, so we keep the old state on show
  // until the marker reaches this stage.
  assign marker_s15 = token_marker(mwd_lane_token_s15.kind);
  assign marker_s16 = token_marker(block_s16.kind);
  assign marker_s17 = token_marker(block_s17.kind);
  assign display_hold = (step && ((state_now == BLOCK_IDLE) || (state_now == BLOCK_BUSY)) &&
      (mwd_hitdet_marker_s14 || marker_s15 || marker_s16 || marker_s17)) ||
      (shaper_hitdet_base_update && (state_q == BLOCK_SETTLE) && (marker_s16 || marker_s17));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      display_hold_q  <= 1'b0;
      display_state_q <= BLOCK_DISABLED;
    end else if (marker) begin
      display_hold_q <= 1'b0;
    end else if (display_hold) begin
      display_hold_q  <= 1'b1;
      display_state_q <= state_q;
    end
  end

  // Status and handshake
  assign lane_ctrl_state = display_hold_q ? display_state_q : state_q;
  assign lane_ctrl_idle = (state_q != BLOCK_BUSY) && (leave_q == '0) && !record_hitdet_busy;
  assign lane_ctrl_commit_ack = ack_q;
  assign lane_ctrl_apply = apply_q;

  // The clear meets channel 0 of the first instant after a step drain, and
  // the sample that was on the port in the apply cycle after a timed drain
  assign hitdet_ingress_clear = apply_timed_q ? clear_delay_q[0] : clear_delay_q[2];

  // Fields this module does not read
  assign cfg_unused = ctrl_lane_cfg ^ lane_cfg_hold;
  assign token_unused = token_s16 ^ block_s18;

endmodule
