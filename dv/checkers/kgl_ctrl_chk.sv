// Assertions for kgl_ctrl
module kgl_ctrl_chk
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [31:0] apb_prdata,
    input logic apb_pready,
    input logic apb_pslverr,
    input kgl_table_e regs_table_select,

    // Time base and sync
    input logic sync,
    input logic regs_run,
    input logic status_idle_q,
    input kgl_count_t regs_sync_value,
    input kgl_count_t time_count,
    input kgl_count_t ctrl_admit_horizon,
    input kgl_count_t ctrl_merge_horizon,
    input logic time_egress_apply,

    // Commit sequence and active copies
    input logic [NUM_BLOCKS-1:0] regs_blocks_commit_set,
    input logic [NUM_BLOCKS-1:0] ctrl_lane_commit,
    input logic [NUM_BLOCKS-1:0] lane_ctrl_commit_ack,
    input logic [NUM_BLOCKS-1:0] lane_ctrl_apply,
    input kgl_block_state_e [NUM_BLOCKS-1:0] lane_ctrl_state,
    input logic [NUM_BLOCKS-1:0] blocks_regs_commit_pending,
    input logic [NUM_BLOCKS-1:0] ctrl_admit_block_clear,
    input kgl_lane_cfg_t [NUM_BLOCKS-1:0] ctrl_lane_cfg,
    input kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_admit_share_cfg,
    input logic [3:0][QUANTUM_W-1:0] ctrl_egress_quantum,

    // Run-static settings
    input kgl_coinc_cfg_t ctrl_coinc_cfg,
    input logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] regs_pair_map,
    input logic [2*NUM_BLOCKS-1:0][2*NUM_BLOCKS-1:0] ctrl_coinc_pair_map,
    input logic [NUM_BLOCKS-1:0][COARSE_OFFSET_W-1:0] ctrl_build_coarse_offset,
    input logic [ENERGY_SHIFT_W-1:0] ctrl_build_energy_shift,

    // Cascade
    input kgl_casc_cfg_t ctrl_casc_cfg,
    input logic ctrl_casc_idle,
    input logic ctrl_casc_restart,
    input kgl_casc_status_t casc_ctrl_status,

    // Table port
    input logic ctrl_build_table_valid,
    input kgl_table_req_t ctrl_build_table_req,
    input logic build_ctrl_table_done,

    // Event sources
    input kgl_single_event_t build_ctrl_event,
    input kgl_single_event_t admit_ctrl_event,
    input logic egress_ctrl_singles_drop,
    input logic [BLOCK_W-1:0] egress_ctrl_singles_drop_block,

    // Frame marks
    input logic ctrl_egress_frame_valid,
    input logic [31:0] ctrl_egress_frame_number,
    input kgl_count_t ctrl_egress_frame_time,
    input logic egress_ctrl_frame_taken
);

  localparam logic [15:0] TIME_LO_ADDRESS = 16'h0018;
  localparam logic [15:0] TABLE_DATA_ADDRESS = 16'h0064;
  localparam logic [15:0] STATUS_ADDRESS = 16'h000C;
  localparam logic [15:0] COMMIT_ADDRESS = 16'h0028;
  localparam logic [15:0] CASC_SLACK_ADDRESS = 16'h0204;
  localparam int unsigned REGISTER_WAIT = 2;
  localparam int unsigned TABLE_WAIT_LIMIT = 64;

  // Block words, offset / 4
  localparam logic [5:0] WORD_COARSE_OFFSET = 6'd9;
  localparam logic [5:0] WORD_WEIGHT = 6'd11;
  localparam logic [5:0] WORD_BLK_STATUS = 6'd28;
  localparam int unsigned SHADOW_WORDS = 28;
  localparam int unsigned SNAP_WORDS_MAX = 32;

  // Words that the apply of a commit moves, all but the run-static offset and
  // the weights, which follow the frame rule
  function automatic logic lane_word(input logic [5:0] word);
    return word < 6'(SHADOW_WORDS) && word != WORD_COARSE_OFFSET && word != WORD_WEIGHT;
  endfunction

  // Admission fields of the share settings, the ones a commit applies
  typedef struct packed {
    logic [TOKEN_RATE_W-1:0] token_rate;
    logic [TOKEN_DEPTH_W-1:0] token_depth;
    logic [RESERVED_W-1:0] reserved;
    logic [CAP_W-1:0] cap;
  } kgl_admit_cfg_t;

  function automatic int unsigned clamp(input int unsigned value, input int unsigned low,
                                        input int unsigned high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  // Whether the active copies hold one written shadow word, clamped
  function automatic logic word_applied(input kgl_lane_cfg_t lane, input kgl_admit_cfg_t admit,
                                        input logic [4:0] word, input logic [31:0] data);
    int unsigned pre;
    int unsigned post;
    int unsigned channel;
    channel = 32'(word[1:0]);
    unique case (word) inside
      5'd0: begin
        return {lane.table_bypass, lane.singles_enable, lane.snapshot_enable, lane.pileup_reject,
                lane.double_mwd, lane.enable} == data[5:0];
      end
      5'd1: begin
        return 32'(lane.m1) == clamp(32'(data[5:0]), 2, 32) &&
            32'(lane.m2) == clamp(32'(data[13:8]), 2, 32) &&
            32'(lane.trap_length) == clamp(32'(data[21:16]), 2, 32) && lane.gap == data[29:24];
      end
      5'd2: begin
        return 32'(lane.cft_delay) == clamp(32'(data[3:0]), 1, 8) &&
            lane.cft_fraction == data[15:8] && lane.walk_shift == data[20:16];
      end
      5'd3: return lane.holdoff == data[7:0];
      5'd4: return lane.baseline_log == data[2:0];
      5'd5: return lane.arrival_threshold == data[19:0];
      5'd6: return lane.stuck_limit == data[15:0];
      5'd7: return admit.token_rate == data[15:0] && admit.token_depth == data[23:16];
      5'd8: return admit.reserved == data[7:0] && admit.cap == data[25:16];
      5'd10: begin
        pre  = clamp(32'(data[5:0]), 0, SNAP_WORDS_MAX);
        post = 32'(data[13:8]);
        if (pre + post > SNAP_WORDS_MAX) begin
          post = SNAP_WORDS_MAX - pre;
        end else if (pre + post == 0) begin
          post = 1;
        end
        return 32'(lane.snap_pre) == pre && 32'(lane.snap_post) == post &&
            lane.snap_prescale == data[23:16];
      end
      [5'd12 : 5'd15]: begin
        return 32'(lane.channel[channel].pedestal) == 32'(data[15:0]) &&
            lane.channel[channel].gain == data[31:16];
      end
      [5'd16 : 5'd19]: return lane.channel[channel].inv_tau1 == data[15:0];
      [5'd20 : 5'd23]: return lane.channel[channel].inv_tau2 == data[15:0];
      [5'd24 : 5'd27]: return lane.channel[channel].threshold == data[19:0];
      default: return 1'b1;
    endcase
  endfunction

  // Cycles of the access phase before pready
  logic [7:0] access_wait_q;
  logic setup_seen_q;
  logic [7:0] register_wait;
  logic table_access;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_wait_q <= '0;
    end else if (apb_psel && apb_penable && !apb_pready) begin
      access_wait_q <= access_wait_q + 8'd1;
    end else begin
      access_wait_q <= '0;
    end
  end

  // A transfer pending across reset counts its first cycle after reset as setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen_q <= 1'b0;
    end else if (apb_pready) begin
      setup_seen_q <= 1'b0;
    end else if (apb_psel && !apb_penable) begin
      setup_seen_q <= 1'b1;
    end
  end

  assign register_wait = setup_seen_q ? 8'(REGISTER_WAIT) : 8'(REGISTER_WAIT + 1);
  assign table_access  = apb_paddr == TABLE_DATA_ADDRESS && regs_table_select != TABLE_WALK;

  // Simulation starts from random state without a reset edge, so the reset
  // checks wait for two clocks
  int unsigned clocks_seen;
  logic started;
  logic checking;

  initial clocks_seen = 0;

  always @(posedge clk) begin
    if (clocks_seen < 2) begin
      clocks_seen <= clocks_seen + 1;
    end
  end

  assign started  = clocks_seen >= 2;
  assign checking = started && rst_n;

  // APB
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!checking) apb_pready |-> apb_psel && apb_penable);
  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!checking) apb_pslverr |-> apb_pready);
  a_register_wait_states :
  assert property (@(posedge clk) disable iff (!checking)
      apb_pready && !table_access |-> access_wait_q == register_wait);
  a_table_wait_states :
  assert property (@(posedge clk) disable iff (!checking)
      apb_pready && table_access |-> access_wait_q >= register_wait);
  a_table_completes :
  assert property (@(posedge clk) disable iff (!checking) access_wait_q < 8'(TABLE_WAIT_LIMIT));
  a_reset_no_pready :
  assert property (@(posedge clk) started && !rst_n |-> !apb_pready && !apb_pslverr);
  a_first_cycle_no_pready :
  assert property (@(posedge clk) started && rst_n && !$past(rst_n) |-> !apb_pready);
  a_known_prdata :
  assert property (@(posedge clk) disable iff (!checking) apb_pready && !apb_pwrite |-> !$isunknown(
      apb_prdata
  ));

  // Time base. With the cascade on, a sync also needs the peer idle.
  logic sync_accept;

  assign sync_accept = sync && !regs_run && status_idle_q &&
      (!ctrl_casc_cfg.enable || casc_ctrl_status.peer_idle);

  a_count_steps_by_one :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && !$past(
      sync_accept
  ) && $changed(
      time_count
  ) |-> time_count == $past(
      time_count
  ) + 1'b1);
  a_sync_loads :
  assert property (@(posedge clk) disable iff (!checking) sync_accept |=> time_count == $past(
      regs_sync_value
  ));
  a_time_read_current :
  assert property (@(posedge clk) disable iff (!checking)
      apb_pready && !apb_pwrite && apb_paddr == TIME_LO_ADDRESS |-> apb_prdata == time_count[31:0]);
  a_horizon :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) |-> ctrl_admit_horizon == $past(
      time_count
  ) - SAMPLE_COUNT_W'(MERGE_BOUND) && ctrl_merge_horizon == ctrl_admit_horizon);

  // Commit sequence
  logic [NUM_BLOCKS-1:0] pending_q;
  logic [NUM_BLOCKS-1:0] taken_q;
  logic [NUM_BLOCKS-1:0] shown_pending;
  logic [NUM_BLOCKS-1:0] copy;
  kgl_count_t count_q;
  logic sync_accept_q;
  logic count_step;

  // A taken commit stays pending up to its apply cycle A, and reads as done
  // from A + 1 on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      taken_q <= '0;
      count_q <= '0;
      sync_accept_q <= 1'b0;
    end else begin
      pending_q <= regs_blocks_commit_set | (pending_q & ~lane_ctrl_commit_ack);
      taken_q <= lane_ctrl_commit_ack | (taken_q & ~lane_ctrl_apply);
      count_q <= time_count;
      sync_accept_q <= sync_accept;
    end
  end

  assign shown_pending = pending_q | taken_q;
  assign copy = lane_ctrl_apply & taken_q;

  // Count step of this cycle, not given by a sync
  assign count_step = (time_count != count_q) && !sync_accept_q;

  // Register reads sample in their first access cycle, two cycles before
  // pready
  logic read_done;
  logic block_page;
  logic [BLOCK_W-1:0] page_block;
  logic [5:0] page_word;
  logic [NUM_BLOCKS-1:0] shown_pending_q;
  logic [NUM_BLOCKS-1:0] sampled_pending;
  logic [31:0] sampled_all;

  assign read_done = apb_pready && !apb_pslverr && !apb_pwrite;
  assign block_page = apb_paddr[15:14] == 2'b00 &&
      (apb_paddr[13:12] == 2'b01 || apb_paddr[13:12] == 2'b10) && apb_paddr[1:0] == 2'b00;
  assign page_block = {apb_paddr[13], apb_paddr[11:8]};
  assign page_word = apb_paddr[7:2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_pending_q <= '0;
      sampled_pending <= '0;
    end else begin
      shown_pending_q <= shown_pending;
      sampled_pending <= shown_pending_q;
    end
  end

  assign sampled_all = 32'(sampled_pending);

  a_commit_pending_shown :
  assert property (@(posedge clk) disable iff (!checking)
      blocks_regs_commit_pending == shown_pending);
  a_commit_read_pending :
  assert property (@(posedge clk) disable iff (!checking)
      read_done && apb_paddr == COMMIT_ADDRESS |->
      apb_prdata[NUM_BLOCKS-1:0] == sampled_pending);
  a_status_read_pending :
  assert property (@(posedge clk) disable iff (!checking)
      read_done && apb_paddr == STATUS_ADDRESS |-> apb_prdata[1] == |sampled_pending);
  a_blk_status_read_pending :
  assert property (@(posedge clk) disable iff (!checking)
      read_done && block_page && page_word == WORD_BLK_STATUS |->
      apb_prdata[8] == sampled_all[page_block]);

  // Shadow words as written over APB. A write that completes in cycle c shows
  // here from c + 1, so in the apply cycle A these hold the writes that
  // completed in A - 1 or earlier, which are exactly the ones the apply takes.
  logic shadow_write;
  logic [NUM_BLOCKS-1:0][SHADOW_WORDS-1:0][31:0] shadow_q;
  logic [NUM_BLOCKS-1:0][SHADOW_WORDS-1:0] written_q;
  logic [NUM_BLOCKS-1:0][SHADOW_WORDS-1:0][31:0] taken_shadow_q;
  logic [NUM_BLOCKS-1:0][SHADOW_WORDS-1:0] taken_written_q;
  logic [NUM_BLOCKS-1:0] copy_matches;

  assign shadow_write = apb_pready && !apb_pslverr && apb_pwrite && block_page && lane_word(
      page_word
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      taken_written_q <= '0;
    end else begin
      if (shadow_write) begin
        written_q[page_block][page_word[4:0]] <= 1'b1;
      end
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        if (copy[block]) begin
          taken_written_q[block] <= written_q[block];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shadow_write) begin
      shadow_q[page_block][page_word[4:0]] <= apb_pwdata;
    end
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (copy[block]) begin
        taken_shadow_q[block] <= shadow_q[block];
      end
    end
  end

  always_comb begin
    kgl_admit_cfg_t admit;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      admit = '{
          token_rate: ctrl_admit_share_cfg[block].token_rate,
          token_depth: ctrl_admit_share_cfg[block].token_depth,
          reserved: ctrl_admit_share_cfg[block].reserved,
          cap: ctrl_admit_share_cfg[block].cap
      };
      copy_matches[block] = 1'b1;
      for (int word = 0; word < int'(SHADOW_WORDS); word++) begin
        if (taken_written_q[block][word] && !word_applied(
                ctrl_lane_cfg[block], admit, 5'(word), taken_shadow_q[block][word]
            )) begin
          copy_matches[block] = 1'b0;
        end
      end
    end
  end

  // Cycles since the lane last showed settle right after unlocked, a relock
  // outside a drain, whose clear comes 97 cycles later. A later relock within
  // 95 cycles takes the place of the earlier one, which then has no clear. A
  // relock exactly 96 cycles after the earlier one comes as the earlier clear
  // is set, so that clear still comes, in the cycle after the later relock.
  localparam int unsigned RELOCK_CLEAR_CYCLES = 97;
  int unsigned relock_age_q[NUM_BLOCKS];
  int unsigned relock_gap_q[NUM_BLOCKS];
  logic [NUM_BLOCKS-1:0] shown_unlocked_q;
  logic [NUM_BLOCKS-1:0] relock_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_unlocked_q <= '0;
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        relock_age_q[block] <= RELOCK_CLEAR_CYCLES + 1;
        relock_gap_q[block] <= RELOCK_CLEAR_CYCLES + 1;
      end
    end else begin
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        shown_unlocked_q[block] <= lane_ctrl_state[block] == BLOCK_UNLOCKED;
        if (shown_unlocked_q[block] && lane_ctrl_state[block] == BLOCK_SETTLE) begin
          relock_age_q[block] <= 1;
          relock_gap_q[block] <= relock_age_q[block];
        end else if (relock_age_q[block] <= RELOCK_CLEAR_CYCLES) begin
          relock_age_q[block] <= relock_age_q[block] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      relock_clear[block] = relock_age_q[block] == RELOCK_CLEAR_CYCLES ||
          (relock_age_q[block] == 1 && relock_gap_q[block] == RELOCK_CLEAR_CYCLES - 1);
    end
  end

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    a_commit_when_pending :
    assert property (@(posedge clk) disable iff (!checking) ctrl_lane_commit[block] |-> $past(
        pending_q[block]
    ));
    // An offer opens only in the cycle after such a step, because a lane
    // takes the step before the offer as the start of the commit
    a_commit_offer_opens_at_slot :
    assert property (@(posedge clk) disable iff (!checking) $rose(
        ctrl_lane_commit[block]
    ) |-> $past(
        count_step
    ));
    a_commit_offer_ends :
    assert property (@(posedge clk) disable iff (!checking)
        ctrl_lane_commit[block] && lane_ctrl_commit_ack[block] |=> !ctrl_lane_commit[block]);
    a_clear_after_apply :
    assert property (@(posedge clk) disable iff (!checking) $past(
        rst_n
    ) |-> ctrl_admit_block_clear[block] == ($past(
        lane_ctrl_apply[block]
    ) || relock_clear[block]));

    // Only the apply of a taken commit moves the active copy, at the end of
    // its cycle, and it takes the shadow of that cycle
    a_lane_cfg_at_apply :
    assert property (@(posedge clk) disable iff (!checking) $past(
        rst_n
    ) && !$past(
        copy[block]
    ) |-> $stable(
        ctrl_lane_cfg[block]
    ));
    a_share_cfg_at_apply :
    assert property (@(posedge clk) disable iff (!checking) $past(
        rst_n
    ) && !$past(
        copy[block]
    ) |-> $stable(
        {
          ctrl_admit_share_cfg[block].token_rate,
          ctrl_admit_share_cfg[block].token_depth,
          ctrl_admit_share_cfg[block].reserved,
          ctrl_admit_share_cfg[block].cap
        }
    ));
    a_shadow_taken_at_apply :
    assert property (@(posedge clk) disable iff (!checking) copy[block] |=> copy_matches[block]);
    a_weights_at_egress_apply :
    assert property (@(posedge clk) disable iff (!checking) $past(
        rst_n
    ) && !$past(
        time_egress_apply
    ) |-> $stable(
        {ctrl_admit_share_cfg[block].singles_weight, ctrl_admit_share_cfg[block].snapshot_weight}
    ));

    // Windows reach the lane clamped
    a_lane_cfg_legal :
    assert property (@(posedge clk) disable iff (!checking)
        ctrl_lane_cfg[block].m1 inside {[2 : 32]} && ctrl_lane_cfg[block].m2 inside {[2 : 32]} &&
        ctrl_lane_cfg[block].trap_length inside {[2 : 32]} &&
        ctrl_lane_cfg[block].cft_delay inside {[1 : 8]} &&
        7'(ctrl_lane_cfg[block].snap_pre) + 7'(ctrl_lane_cfg[block].snap_post) inside {[1 : 32]});
  end

  a_quanta_at_egress_apply :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && !$past(
      time_egress_apply
  ) |-> $stable(
      ctrl_egress_quantum
  ));

  // Run-static settings move only while the run bit is clear and the chip idle
  a_run_static :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && !(!$past(
      regs_run
  ) && $past(
      status_idle_q
  )) |-> $stable(
      ctrl_coinc_cfg
  ) && $stable(
      ctrl_coinc_pair_map
  ) && $stable(
      ctrl_build_coarse_offset
  ) && $stable(
      ctrl_build_energy_shift
  ) && $stable(
      {ctrl_casc_cfg.enable, ctrl_casc_cfg.position, ctrl_casc_cfg.slack}
  ));

  // Cascade settings and the pair map that goes with them
  function automatic logic ring_map_ok(
      input logic enable, input logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] own,
      input logic [2*NUM_BLOCKS-1:0][2*NUM_BLOCKS-1:0] ring);
    for (int row = 0; row < 2 * int'(NUM_BLOCKS); row++) begin
      for (int column = 0; column < 2 * int'(NUM_BLOCKS); column++) begin
        if (ring[row][column] != ring[column][row]) begin
          return 1'b0;
        end
        if (!enable && ring[row][column] !=
            (row < int'(NUM_BLOCKS) && column < int'(NUM_BLOCKS) && own[row][column])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_casc_slack_legal :
  assert property (@(posedge clk) disable iff (!checking)
      32'(ctrl_casc_cfg.slack) >= CASC_SLACK_MIN);
  a_casc_position_off :
  assert property (@(posedge clk) disable iff (!checking)
      !ctrl_casc_cfg.enable |-> !ctrl_casc_cfg.position);
  a_casc_coinc_cfg :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_coinc_cfg.ring_enable == ctrl_casc_cfg.enable &&
      ctrl_coinc_cfg.ring_position == ctrl_casc_cfg.position);
  a_casc_pair_map :
  assert property (@(posedge clk) disable iff (!checking)
      ring_map_ok(ctrl_casc_cfg.enable, regs_pair_map, ctrl_coinc_pair_map));
  a_casc_idle :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_casc_idle == (status_idle_q && !regs_run));
  a_casc_restart :
  assert property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) |-> ctrl_casc_restart == $past(
      sync_accept
  ));
  a_casc_slack_error :
  assert property (@(posedge clk) disable iff (!checking)
      apb_pready && apb_pwrite && apb_paddr == CASC_SLACK_ADDRESS &&
      32'(apb_pwdata[CASC_SLACK_W-1:0]) < CASC_SLACK_MIN |-> apb_pslverr);

  // Delayed window legal
  a_coinc_delay_legal :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_coinc_cfg.delay != '0 && 32'(ctrl_coinc_cfg.delay) <= COINC_DELAY_MAX &&
      {ctrl_coinc_cfg.delay, 6'd0} > 17'({ctrl_coinc_cfg.window, 1'b0}));

  // Table port: a one-cycle start, then the request holds until done
  logic table_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_pending_q <= 1'b0;
    end else if (ctrl_build_table_valid) begin
      table_pending_q <= 1'b1;
    end else if (build_ctrl_table_done) begin
      table_pending_q <= 1'b0;
    end
  end

  a_table_start_alone :
  assert property (@(posedge clk) disable iff (!checking)
      !ctrl_build_table_valid || !table_pending_q);
  a_table_request_held :
  assert property (@(posedge clk) disable iff (!checking)
      table_pending_q && !build_ctrl_table_done |=> $stable(ctrl_build_table_req));
  a_table_done_answers :
  assert property (@(posedge clk) disable iff (!checking)
      build_ctrl_table_done |-> table_pending_q && !ctrl_build_table_valid);

  // Event sources report kinds and blocks that have a counter
  a_build_event_kind :
  assert property (@(posedge clk) disable iff (!checking)
      build_ctrl_event.valid |-> build_ctrl_event.kind inside {SINGLE_INVALID_ENERGY, SINGLE_DISABLED}
      && 32'(build_ctrl_event.block) < NUM_BLOCKS);
  a_admit_event_kind :
  assert property (@(posedge clk) disable iff (!checking)
      admit_ctrl_event.valid |-> admit_ctrl_event.kind inside {SINGLE_ACCEPTED,
      SINGLE_ADMISSION_DROP, SINGLE_BUFFER_FULL, SINGLE_LATE} &&
      32'(admit_ctrl_event.block) < NUM_BLOCKS);
  a_singles_drop_block :
  assert property (@(posedge clk) disable iff (!checking)
      egress_ctrl_singles_drop |-> 32'(egress_ctrl_singles_drop_block) < NUM_BLOCKS);

  // Frame marks
  a_frame_held :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_egress_frame_valid && !egress_ctrl_frame_taken |=>
      ctrl_egress_frame_valid && $stable(
      ctrl_egress_frame_number
  ) && $stable(
      ctrl_egress_frame_time
  ));
  a_frame_taken_when_valid :
  assert property (@(posedge clk) disable iff (!checking)
      egress_ctrl_frame_taken |-> ctrl_egress_frame_valid);

endmodule
