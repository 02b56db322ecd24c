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
    input logic [NUM_BLOCKS-1:0] ctrl_admit_block_clear,
    input kgl_lane_cfg_t [NUM_BLOCKS-1:0] ctrl_lane_cfg,
    input kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_admit_share_cfg,
    input logic [3:0][QUANTUM_W-1:0] ctrl_egress_quantum,

    // Run-static settings
    input kgl_coinc_cfg_t ctrl_coinc_cfg,
    input logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] ctrl_coinc_pair_map,
    input logic [NUM_BLOCKS-1:0][COARSE_OFFSET_W-1:0] ctrl_build_coarse_offset,
    input logic [ENERGY_SHIFT_W-1:0] ctrl_build_energy_shift,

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
  localparam int unsigned REGISTER_WAIT = 2;
  localparam int unsigned TABLE_WAIT_LIMIT = 64;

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

  // Time base
  logic sync_accept;

  assign sync_accept = sync && !regs_run && status_idle_q;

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
  kgl_count_t count_q;
  logic sync_accept_q;
  logic count_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      count_q <= '0;
      sync_accept_q <= 1'b0;
    end else begin
      pending_q <= regs_blocks_commit_set | (pending_q & ~lane_ctrl_commit_ack);
      count_q <= time_count;
      sync_accept_q <= sync_accept;
    end
  end

  // Count step of this cycle, not given by a sync
  assign count_step = (time_count != count_q) && !sync_accept_q;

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
    ) |-> ctrl_admit_block_clear[block] == $past(
        lane_ctrl_apply[block]
    ));
    a_lane_cfg_at_apply :
    assert property (@(posedge clk) disable iff (!checking) $past(
        rst_n
    ) && !$past(
        lane_ctrl_apply[block]
    ) |-> $stable(
        ctrl_lane_cfg[block]
    ));
    a_share_cfg_at_apply :
    assert property (@(posedge clk) disable iff (!checking) $past(
        rst_n
    ) && !$past(
        lane_ctrl_apply[block]
    ) |-> $stable(
        {
          ctrl_admit_share_cfg[block].token_rate,
          ctrl_admit_share_cfg[block].token_depth,
          ctrl_admit_share_cfg[block].reserved,
          ctrl_admit_share_cfg[block].cap
        }
    ));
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
  ));

  // Delayed window legal
  a_coinc_delay_legal :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_coinc_cfg.delay != '0 && 32'(ctrl_coinc_cfg.delay) <= COINC_DELAY_MAX &&
      {ctrl_coinc_cfg.delay, 6'd0} > 17'({ctrl_coinc_cfg.window, 1'b0}));

  // Table port
  a_table_request_held :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_build_table_valid && !build_ctrl_table_done |=>
      ctrl_build_table_valid && $stable(
      ctrl_build_table_req
  ));
  a_table_done_answers :
  assert property (@(posedge clk) disable iff (!checking)
      build_ctrl_table_done |-> ctrl_build_table_valid);
  a_table_valid_drops :
  assert property (@(posedge clk) disable iff (!checking)
      build_ctrl_table_done |=> !ctrl_build_table_valid);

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
