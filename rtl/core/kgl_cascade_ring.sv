// Ring merge of the cascade port
// Released local singles wait in the hold FIFO, and a three-stage pipeline
// merges them with the receive FIFO head in (time, global block) order. Stage
// 0 registers the floor F and the used remote progress U, stage 1 picks one
// action from both heads and registers it with the ring progress, and stage 2
// pops or drops, hands the single on and writes the gaps that stage 1 used.
module kgl_cascade_ring
  import kgl_pkg::*;
#(
    // Kept for the common port list, the ring merge does not look at blocks
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned NUM_BLOCKS = 16
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,

    input kgl_casc_cfg_t  cfg,
    input kgl_coinc_cfg_t coinc_cfg,
    input kgl_count_t     now,
    input logic           restart,

    // Local singles and merge progress
    input  logic             local_valid,
    input  kgl_ring_single_t local_single,
    output logic             local_ready,
    input  kgl_time_t        local_progress,

    // Receive FIFO head and remote state
    input  logic             head_valid,
    input  kgl_ring_single_t head,
    output logic             head_pop,
    input  logic             remote_progress_valid,
    input  kgl_time_t        remote_progress,
    input  kgl_time_t        stream_bound,
    input  logic             gap_valid,
    input  kgl_time_t        gap_first,
    input  kgl_time_t        gap_last,

    // Ring stream
    output logic                             ring_valid,
    output kgl_ring_single_t                 ring_single,
    input  logic                             ring_ready,
    output kgl_time_t                        ring_progress,
    output kgl_gap_t         [CASC_GAPS-1:0] gaps,

    output logic event_rx_single,
    output logic event_rx_late,
    output logic timeout,
    output logic idle
);

  localparam int unsigned SINGLE_W = $bits(kgl_ring_single_t);
  localparam int unsigned HOLD_COUNT_W = $clog2(CASC_HOLD_DEPTH + 1);
  localparam int unsigned GAP_INDEX_W = $clog2(CASC_GAPS);
  localparam int unsigned SETTLE_CYCLES = 15;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned MARGIN_W = COINC_DELAY_W + FRACTION_W + 2;

  typedef enum logic [1:0] {
    ACTION_IDLE   = 2'd0,
    ACTION_LOCAL  = 2'd1,
    ACTION_REMOTE = 2'd2,
    ACTION_LATE   = 2'd3
  } action_e;

  // Restart and enable rise
  // S comes from the receive side a cycle after a restart, so no time-out
  // gap is formed in the next two cycles.
  logic       enable_q;
  logic       enable_rise;
  logic       clear;
  logic [1:0] gap_hold_q;
  logic       receive_gap;

  assign enable_rise = cfg.enable && !enable_q;
  assign clear = restart || enable_rise || !cfg.enable;
  assign receive_gap = gap_valid && cfg.enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q   <= 1'b0;
      gap_hold_q <= 2'b11;
    end else begin
      enable_q   <= cfg.enable;
      gap_hold_q <= clear ? 2'b11 : {gap_hold_q[0], 1'b0};
    end
  end

  // Only the delay and window of the coincidence settings are used here
  logic           [CASC_DIGEST_W-1:0] digest_unused;
  kgl_coinc_cfg_t                     coinc_cfg_unused;

  assign digest_unused = cfg.digest;
  assign coinc_cfg_unused = coinc_cfg;

  // Hold FIFO
  // The singles sit in a register-file RAM, and the head is the RAM's read
  // register. A single written into an empty FIFO is read in the next cycle,
  // so it reaches the head two cycles after its release and P is delayed to
  // match. After a pop the next single is read in the same cycle, so the head
  // is refilled before stage 1 looks again.
  localparam int unsigned HOLD_ADDR_W = $clog2(CASC_HOLD_DEPTH);

  kgl_ring_single_t                    hold_head;
  logic                                hold_valid;
  logic                                hold_pop;
  logic                                hold_push;
  logic                                hold_load;
  logic             [ HOLD_ADDR_W-1:0] hold_write_q;
  logic             [ HOLD_ADDR_W-1:0] hold_read_q;
  logic             [HOLD_COUNT_W-1:0] hold_stored_q;
  logic             [HOLD_COUNT_W-1:0] hold_stored_next;
  logic                                hold_valid_q;
  logic                                hold_ready_q;
  logic                                hold_empty;

  assign hold_push = local_valid && hold_ready_q;
  assign hold_load = (hold_stored_q != '0) && (!hold_valid_q || hold_pop);
  assign hold_stored_next = hold_stored_q + HOLD_COUNT_W'(hold_push) - HOLD_COUNT_W'(hold_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_write_q  <= '0;
      hold_read_q   <= '0;
      hold_stored_q <= '0;
      hold_valid_q  <= 1'b0;
      hold_ready_q  <= 1'b0;
    end else begin
      if (hold_push) begin
        hold_write_q <= hold_write_q + 1'b1;
      end
      if (hold_load) begin
        hold_read_q <= hold_read_q + 1'b1;
      end
      hold_stored_q <= hold_stored_next;
      hold_valid_q  <= hold_load || (hold_valid_q && !hold_pop);
      hold_ready_q  <= hold_stored_next != HOLD_COUNT_W'(CASC_HOLD_DEPTH);
    end
  end

  kgl_ram_1r1w #(
      .DEPTH(CASC_HOLD_DEPTH),
      .WIDTH(SINGLE_W)
  ) u_hold (
      .clk    (clk),
      .wr_en  (hold_push),
      .wr_addr(hold_write_q),
      .wr_data(local_single),
      .rd_en  (hold_load),
      .rd_addr(hold_read_q),
      .rd_data(hold_head)
  );

  assign local_ready = hold_ready_q;
  assign hold_valid  = hold_valid_q;
  assign hold_empty  = !hold_valid_q && (hold_stored_q == '0);

  // Run-static offsets
  // F and F + 1 are taken as two subtracts from the count, and the Pr
  // against F compare adds a constant instead of subtracting F, so no adder
  // sits in front of the compare.
  kgl_count_t                floor_offset_q;
  kgl_count_t                floor_next_offset_q;
  kgl_time_t                 floor_compare_offset_q;
  logic       [MARGIN_W-1:0] margin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_offset_q         <= '0;
      floor_next_offset_q    <= '0;
      floor_compare_offset_q <= '0;
      margin_q               <= '0;
    end else begin
      floor_offset_q <= SAMPLE_COUNT_W'(MERGE_BOUND + 1) + SAMPLE_COUNT_W'(cfg.slack);
      floor_next_offset_q <= SAMPLE_COUNT_W'(MERGE_BOUND) + SAMPLE_COUNT_W'(cfg.slack);
      floor_compare_offset_q <= {SAMPLE_COUNT_W'(MERGE_BOUND + 1) + SAMPLE_COUNT_W'(cfg.slack),
                                 {FRACTION_W{1'b0}}} - TIME_W'((1 << FRACTION_W) - 1);
      margin_q <= MARGIN_W'({coinc_cfg.delay, {FRACTION_W{1'b0}}}) +
          MARGIN_W'(coinc_cfg.window) + MARGIN_W'({coinc_cfg.window, 1'b0});
    end
  end

  // Stage 0: floor and used remote progress, and P delayed by the two
  // cycles from a release to the hold FIFO head
  kgl_time_t floor_time;
  kgl_time_t floor_next_time;
  kgl_time_t remote_minus_floor;
  logic      remote_usable;
  logic      remote_above_floor;

  assign floor_time = {now - floor_offset_q, {FRACTION_W{1'b1}}};
  assign floor_next_time = {now - floor_next_offset_q, {FRACTION_W{1'b0}}};
  assign remote_minus_floor = remote_progress - {now, {FRACTION_W{1'b0}}} + floor_compare_offset_q;

  // Pr is cleared by the receive side in the same cycle, so it is not used
  assign remote_usable = remote_progress_valid && !clear;
  assign remote_above_floor = remote_usable && !remote_minus_floor[TIME_W-1];

  kgl_time_t floor_s1;
  kgl_time_t used_s1;
  kgl_time_t used_next_s1;
  logic      timeout_s1;
  kgl_time_t bound_s1;
  kgl_time_t progress_delay_q;
  kgl_time_t progress_s1;
  kgl_time_t progress_next_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_s1         <= '0;
      used_s1          <= '0;
      used_next_s1     <= '0;
      timeout_s1       <= 1'b0;
      bound_s1         <= '0;
      progress_delay_q <= '0;
      progress_s1      <= '0;
      progress_next_s1 <= '0;
    end else begin
      floor_s1         <= floor_time;
      used_s1          <= remote_above_floor ? remote_progress : floor_time;
      used_next_s1     <= remote_above_floor ? remote_progress + 1'b1 : floor_next_time;
      timeout_s1       <= cfg.enable && !remote_above_floor;
      bound_s1         <= stream_bound;
      progress_delay_q <= local_progress;
      progress_s1      <= progress_delay_q;
      progress_next_s1 <= progress_delay_q + 1'b1;
    end
  end

  // Stage 1: compares
  // Every compare is one modular subtract from registers or FIFO heads, and
  // the results only steer muxes.
  action_e   action_s2;
  logic      receive_gap_pending_q;
  logic      stage1_run;
  kgl_time_t local_time;
  kgl_time_t remote_time;
  logic      local_present;
  logic      remote_present;
  logic      remote_late;
  logic      remote_live;
  logic      local_first;
  logic      local_before_remote;
  logic      local_go;
  logic      local_within_used;
  logic      remote_go;
  logic      progress_before_remote;
  logic      progress_within_used;
  logic      bound_within_floor;

  assign stage1_run = (action_s2 == ACTION_IDLE) && !receive_gap && !receive_gap_pending_q;

  assign local_time = hold_head.time_stamp;
  assign remote_time = head.time_stamp;
  assign local_present = hold_valid;
  assign remote_present = head_valid && cfg.enable;

  assign remote_late = remote_present && !time_before(floor_s1, remote_time);
  assign remote_live = remote_present && !remote_late;
  assign local_before_remote = time_before(local_time, remote_time);
  assign local_first = cfg.position ? local_before_remote : !time_before(remote_time, local_time);
  assign local_go = !cfg.enable || !time_before(cfg.position ? used_s1 : used_next_s1, local_time);
  assign local_within_used = !time_before(used_next_s1, local_time);
  assign remote_go = !time_before(cfg.position ? progress_next_s1 : progress_s1, remote_time);
  assign progress_before_remote = time_before(progress_s1, remote_time);
  assign progress_within_used = !time_before(used_s1, progress_s1);
  assign bound_within_floor = !time_before(floor_s1, bound_s1);

  // Action
  action_e action;

  always_comb begin
    action = ACTION_IDLE;
    if (remote_late) begin
      action = ACTION_LATE;
    end else if (local_present && remote_live) begin
      action = local_first ? ACTION_LOCAL : ACTION_REMOTE;
    end else if (local_present) begin
      action = local_go ? ACTION_LOCAL : ACTION_IDLE;
    end else if (remote_live) begin
      action = remote_go ? ACTION_REMOTE : ACTION_IDLE;
    end
  end

  // Ring progress, the lower of the local and the remote bound
  // A late head still bounds the remote side at t(R) - 1, because singles
  // behind it in the receive FIFO may lie above F and below Pr. The output
  // register below keeps the ring progress from falling back meanwhile.
  kgl_time_t local_bound;
  kgl_time_t remote_bound;
  kgl_time_t progress;

  assign local_bound  = local_time - 1'b1;
  assign remote_bound = remote_time - 1'b1;

  always_comb begin
    if (!cfg.enable) begin
      progress = local_present ? local_bound : progress_s1;
    end else if (local_present && remote_present) begin
      progress = local_before_remote ? local_bound : remote_bound;
    end else if (local_present) begin
      progress = local_within_used ? local_bound : used_s1;
    end else if (remote_present) begin
      progress = progress_before_remote ? progress_s1 : remote_bound;
    end else begin
      progress = progress_within_used ? progress_s1 : used_s1;
    end
  end

  // Stage 1 registers
  kgl_time_t progress_s2;
  logic      late_s2;
  kgl_time_t late_time_s2;
  logic      timeout_over_s2;
  logic      timeout_open_s2;
  kgl_time_t timeout_first_s2;
  kgl_time_t timeout_last_s2;
  logic      handed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_s2 <= ACTION_IDLE;
    end else if (stage1_run) begin
      action_s2 <= action;
    end else if (action_s2 == ACTION_LATE || handed) begin
      action_s2 <= ACTION_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_s2     <= '0;
      late_s2         <= 1'b0;
      timeout_over_s2 <= 1'b0;
      timeout_open_s2 <= 1'b0;
    end else begin
      late_s2 <= stage1_run && remote_late;
      timeout_over_s2 <= stage1_run && !timeout_s1;
      timeout_open_s2 <= stage1_run && !clear && (gap_hold_q == '0) && timeout_s1 &&
          bound_within_floor;
      if (stage1_run) begin
        progress_s2 <= progress;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_run) begin
      late_time_s2     <= remote_time;
      timeout_first_s2 <= bound_s1;
      timeout_last_s2  <= floor_s1;
    end
  end

  // Stage 2: hand on, pop and drop
  assign ring_valid = (action_s2 == ACTION_LOCAL) || (action_s2 == ACTION_REMOTE);
  assign ring_single = (action_s2 == ACTION_LOCAL) ? hold_head : head;
  assign handed = ring_valid && ring_ready;
  assign hold_pop = handed && (action_s2 == ACTION_LOCAL);
  assign head_pop = (handed && (action_s2 == ACTION_REMOTE)) || (action_s2 == ACTION_LATE);
  assign event_rx_single = handed && (action_s2 == ACTION_REMOTE);
  assign event_rx_late = action_s2 == ACTION_LATE;

  // Ring progress output
  // The merge progress can lag a released single, so the local bound can
  // fall back once the single has gone and only a later value is taken. A
  // sync moves the time base anywhere, so the first values after it, after
  // reset and after ENABLE rises are taken as they come.
  kgl_time_t                ring_progress_q;
  logic      [SETTLE_W-1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q        <= SETTLE_W'(SETTLE_CYCLES);
      ring_progress_q <= '0;
    end else begin
      if (restart || enable_rise) begin
        settle_q <= SETTLE_W'(SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (settle_q != '0 || time_before(ring_progress_q, progress_s2)) begin
        ring_progress_q <= progress_s2;
      end
    end
  end

  assign ring_progress = ring_progress_q;

  // Gap table
  kgl_gap_t  [  CASC_GAPS-1:0] table_q;
  logic      [GAP_INDEX_W-1:0] newest_q;
  logic                        tracked_q;
  logic      [GAP_INDEX_W-1:0] tracked_index_q;
  kgl_time_t                   receive_gap_first_q;
  kgl_time_t                   receive_gap_last_q;
  kgl_time_t                   expiry_q;

  // Requests of stage 2
  // A late single found while no time-out entry is open shares the new entry
  // [t(R), F], which covers both because t(R) <= S <= F.
  logic                        stage_add;
  kgl_time_t                   stage_add_first;
  kgl_time_t                   stage_add_last;
  logic                        stage_add_track;
  logic                        stage_update;
  logic                        table_full;

  always_comb begin
    table_full = 1'b1;
    for (int index = 0; index < CASC_GAPS; index++) begin
      table_full &= table_q[index].valid;
    end
  end

  always_comb begin
    stage_add       = 1'b0;
    stage_add_first = late_time_s2;
    stage_add_last  = late_time_s2;
    stage_add_track = 1'b0;
    stage_update    = 1'b0;
    if (timeout_open_s2) begin
      if (!tracked_q) begin
        stage_add       = 1'b1;
        stage_add_first = late_s2 ? late_time_s2 : timeout_first_s2;
        stage_add_last  = timeout_last_s2;
        stage_add_track = 1'b1;
      end else if (late_s2 && table_full && newest_q == tracked_index_q) begin
        stage_add      = 1'b1;
        stage_add_last = timeout_last_s2;
      end else begin
        stage_add    = late_s2;
        stage_update = 1'b1;
      end
    end else begin
      stage_add = late_s2;
    end
  end

  // One new gap per cycle, stage 2 first. The receive side's gap waits a
  // cycle when it meets a stage 2 write, and stage 1 stays idle meanwhile,
  // so the gap is in the table before any progress that depends on it.
  logic      receive_add;
  logic      add;
  kgl_time_t add_first;
  kgl_time_t add_last;
  logic      add_track;
  kgl_time_t receive_first;
  kgl_time_t receive_last;

  assign receive_first = receive_gap_pending_q ? receive_gap_first_q : gap_first;
  assign receive_last = receive_gap_pending_q ? receive_gap_last_q : gap_last;
  assign receive_add = (receive_gap_pending_q || receive_gap) && !stage_add && !stage_update;
  assign add = stage_add || receive_add;
  assign add_first = stage_add ? stage_add_first : receive_first;
  assign add_last = stage_add ? stage_add_last : receive_last;
  assign add_track = stage_add && stage_add_track;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      receive_gap_pending_q <= 1'b0;
    end else if (clear) begin
      receive_gap_pending_q <= 1'b0;
    end else if (receive_gap && !receive_add) begin
      receive_gap_pending_q <= 1'b1;
    end else if (receive_add) begin
      receive_gap_pending_q <= receive_gap && receive_gap_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (gap_valid) begin
      receive_gap_first_q <= gap_first;
      receive_gap_last_q  <= gap_last;
    end
  end

  // Free entry and expiry
  // An entry goes once the ring progress less the margin has passed its end.
  // The threshold is registered from the progress output, so it only lags.
  logic                   free_found;
  logic [GAP_INDEX_W-1:0] free_index;
  logic [  CASC_GAPS-1:0] expire;

  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    for (int index = CASC_GAPS - 1; index >= 0; index--) begin
      if (!table_q[index].valid) begin
        free_found = 1'b1;
        free_index = GAP_INDEX_W'(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expiry_q <= '0;
    end else begin
      expiry_q <= ring_progress_q - TIME_W'(margin_q);
    end
  end

  always_comb begin
    for (int index = 0; index < CASC_GAPS; index++) begin
      expire[index] = table_q[index].valid && (settle_q == '0) &&
          time_before(table_q[index].last, expiry_q);
    end
  end

  // Merge into the newest entry and grow the time-out entry
  logic      [GAP_INDEX_W-1:0] add_index;
  kgl_time_t                   merge_first;
  kgl_time_t                   merge_last;
  kgl_time_t                   update_last;

  assign add_index = free_found ? free_index : newest_q;
  assign merge_first = time_before(
      add_first, table_q[newest_q].first
  ) ? add_first : table_q[newest_q].first;
  assign merge_last = time_before(
      table_q[newest_q].last, add_last
  ) ? add_last : table_q[newest_q].last;
  assign update_last = time_before(
      table_q[tracked_index_q].last, timeout_last_s2
  ) ? timeout_last_s2 : table_q[tracked_index_q].last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q         <= '0;
      newest_q        <= '0;
      tracked_q       <= 1'b0;
      tracked_index_q <= '0;
    end else if (clear) begin
      table_q   <= '0;
      newest_q  <= '0;
      tracked_q <= 1'b0;
    end else begin
      for (int index = 0; index < CASC_GAPS; index++) begin
        if (expire[index]) begin
          table_q[index].valid <= 1'b0;
        end
      end
      if ((expire[tracked_index_q] && !stage_update) || timeout_over_s2) begin
        tracked_q <= 1'b0;
      end

      if (stage_update) begin
        table_q[tracked_index_q].valid <= 1'b1;
        table_q[tracked_index_q].last  <= update_last;
      end

      if (add && free_found) begin
        table_q[add_index].valid <= 1'b1;
        table_q[add_index].first <= add_first;
        table_q[add_index].last  <= add_last;
        newest_q                 <= add_index;
      end else if (add) begin
        table_q[add_index].valid <= 1'b1;
        table_q[add_index].first <= merge_first;
        table_q[add_index].last  <= merge_last;
      end
      if (add_track) begin
        tracked_q       <= 1'b1;
        tracked_index_q <= add_index;
      end
    end
  end

  assign gaps = table_q;

  // Status
  assign timeout = timeout_s1;
  assign idle = hold_empty && (action_s2 == ACTION_IDLE);

endmodule
