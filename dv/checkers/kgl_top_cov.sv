// Test plan cover points seen at the top level
module kgl_top_cov
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic                                                 clk,
    input logic                                                 rst_sync_n,
    input logic                                                 apb_psel,
    input logic                                                 apb_penable,
    input logic                                                 m_axis_tvalid,
    input logic                                                 m_axis_tready,
    input logic                                                 m_axis_tlast,
    input logic              [            2*NUM_BLOCKS-1:0]     lane_tag,
    input logic              [              NUM_BLOCKS-1:0]     lane_valid,
    input logic                                                 ctrl_lane_time_step,
    input logic              [              NUM_BLOCKS-1:0]     lane_ctrl_commit_ack,
    input kgl_lane_events_t  [              NUM_BLOCKS-1:0]     lane_ctrl_events,
    input logic              [              NUM_BLOCKS-1:0]     lane_build_hit_valid,
    input kgl_hit_t          [              NUM_BLOCKS-1:0]     lane_build_hit,
    input kgl_single_event_t                                    build_ctrl_event,
    input kgl_single_event_t                                    admit_ctrl_event,
    input logic              [              NUM_BLOCKS-1:0]     admit_merge_head_valid,
    input logic              [              NUM_BLOCKS-1:0]     admit_merge_pending,
    input logic                                                 merge_casc_single_valid,
    input kgl_single_t                                          merge_casc_single,
    input logic                                                 casc_merge_single_ready,
    input kgl_coinc_cfg_t                                       ctrl_coinc_cfg,
    input logic              [            2*NUM_BLOCKS-1:0][2*NUM_BLOCKS-1:0] ctrl_coinc_pair_map,
    input logic                                                 coinc_egress_prompt_valid,
    input kgl_coinc_t                                           coinc_egress_prompt,
    input logic                                                 egress_coinc_prompt_ready,
    input logic                                                 coinc_egress_delayed_valid,
    input kgl_coinc_t                                           coinc_egress_delayed,
    input logic                                                 egress_coinc_delayed_ready,
    input kgl_coinc_events_t                                    coinc_ctrl_events,
    input logic                                                 coinc_ctrl_idle,
    input logic                                                 egress_ctrl_singles_drop
);

  localparam int unsigned STALL_W = 16;
  localparam logic [STALL_W-1:0] LONG_STALL = STALL_W'(4096);
  localparam int unsigned FLOOD_WINDOW_W = 6;
  localparam int unsigned FLOOD_COUNT_W = 4;
  localparam logic [FLOOD_COUNT_W-1:0] FLOOD_ARRIVALS = FLOOD_COUNT_W'(6);
  localparam int unsigned INDEX_W = $clog2(NUM_BLOCKS);
  localparam int unsigned RING_INDEX_W = $clog2(2 * NUM_BLOCKS);

  // Stream state
  logic in_packet_q;
  logic [STALL_W-1:0] stall_cycles_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      in_packet_q <= 1'b0;
      stall_cycles_q <= '0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        in_packet_q <= !m_axis_tlast;
      end
      if (m_axis_tready) begin
        stall_cycles_q <= '0;
      end else if (stall_cycles_q != '1) begin
        stall_cycles_q <= stall_cycles_q + 1'b1;
      end
    end
  end

  // Lane skew against lane 0
  logic [3:0] skew_seen;

  always_comb begin
    skew_seen = '0;
    for (int block = 1; block < int'(NUM_BLOCKS); block++) begin
      if (lane_valid[0] && lane_tag[1:0] == 2'd0 && lane_valid[block]) begin
        skew_seen[lane_tag[2*block+:2]] = 1'b1;
      end
    end
  end

  // Merged singles against the previous one
  logic merged;
  logic last_valid_q;
  kgl_single_t last_single_q;
  kgl_time_t merged_difference;
  logic other_block;
  logic in_window;
  logic map_allows;

  assign merged = merge_casc_single_valid && casc_merge_single_ready;
  assign merged_difference = merge_casc_single.time_stamp - last_single_q.time_stamp;
  assign other_block = last_valid_q && merge_casc_single.block != last_single_q.block;
  assign in_window = merged_difference <= kgl_time_t'(ctrl_coinc_cfg.window);
  assign map_allows =
      ctrl_coinc_pair_map[RING_INDEX_W'(merge_casc_single.block)][RING_INDEX_W'(last_single_q.block)] &&
      ctrl_coinc_pair_map[RING_INDEX_W'(last_single_q.block)][RING_INDEX_W'(merge_casc_single.block)];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      last_valid_q <= 1'b0;
      last_single_q <= '0;
    end else if (merged) begin
      last_valid_q <= 1'b1;
      last_single_q <= merge_casc_single;
    end
  end

  // Block state seen across the blocks
  logic commit_buffered;
  logic hit_negative;

  always_comb begin
    commit_buffered = 1'b0;
    hit_negative = 1'b0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (lane_ctrl_commit_ack[block] &&
          (admit_merge_head_valid[block] || admit_merge_pending[block])) begin
        commit_buffered = 1'b1;
      end
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        if (lane_build_hit_valid[block] && lane_build_hit[block].energy[channel][ENERGY_CH_W-1]) begin
          hit_negative = 1'b1;
        end
      end
    end
  end

  // Arrivals per block in windows of 64 instants
  // A lane strobes its arrival in any cycle of the instant, so every cycle is
  // counted and only the window boundary follows the time base step.
  logic [FLOOD_WINDOW_W-1:0] flood_instant_q;
  logic [NUM_BLOCKS-1:0][FLOOD_COUNT_W-1:0] flood_arrivals_q;
  logic flood_restart;
  logic flooded;

  assign flood_restart = ctrl_lane_time_step && flood_instant_q == '0;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      flood_instant_q  <= '0;
      flood_arrivals_q <= '0;
    end else begin
      if (ctrl_lane_time_step) begin
        flood_instant_q <= flood_instant_q + 1'b1;
      end
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        if (flood_restart) begin
          flood_arrivals_q[block] <= FLOOD_COUNT_W'(lane_ctrl_events[block].arrival);
        end else if (lane_ctrl_events[block].arrival && flood_arrivals_q[block] != '1) begin
          flood_arrivals_q[block] <= flood_arrivals_q[block] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    flooded = 1'b0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (flood_arrivals_q[block] >= FLOOD_ARRIVALS) begin
        flooded = 1'b1;
      end
    end
  end

  // Reset and APB
  c_apb_first_cycle :
  cover property (@(posedge clk) !rst_sync_n ##1 rst_sync_n && apb_psel && !apb_penable);
  c_apb_pending_at_reset_end :
  cover property (@(posedge clk) !rst_sync_n && apb_psel ##1 rst_sync_n && apb_psel);
  c_reset_in_packet_stalled :
  cover property (@(posedge clk)
      rst_sync_n && in_packet_q && m_axis_tvalid && !m_axis_tready ##1 !rst_sync_n);

  // Lane skew
  c_lane_skew_0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) skew_seen[0]);
  c_lane_skew_1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) skew_seen[1]);
  c_lane_skew_2 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) skew_seen[2]);
  c_lane_skew_3 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) skew_seen[3]);

  // Hits and singles
  c_hit_negative_channel :
  cover property (@(posedge clk) disable iff (!rst_sync_n) hit_negative);
  c_crystal_disabled :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      build_ctrl_event.valid && build_ctrl_event.kind == SINGLE_DISABLED);
  c_admission_drop :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      admit_ctrl_event.valid && admit_ctrl_event.kind == SINGLE_ADMISSION_DROP);
  c_block_flooded :
  cover property (@(posedge clk) disable iff (!rst_sync_n) flooded);
  c_commit_block_buffered :
  cover property (@(posedge clk) disable iff (!rst_sync_n) commit_buffered);
  c_commit_coinc_busy :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      (|lane_ctrl_commit_ack) && !coinc_ctrl_idle);

  // Merged order
  c_equal_times :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      merged && other_block && merged_difference == '0);
  c_pair_map_excluded :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      merged && other_block && in_window && !map_allows && ctrl_coinc_cfg.prompt_enable);
  c_energy_outside_window :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      merged && ctrl_coinc_cfg.prompt_enable &&
      (merge_casc_single.energy < ctrl_coinc_cfg.energy_low ||
       merge_casc_single.energy > ctrl_coinc_cfg.energy_high));

  // Coincidence records
  c_prompt_across_wrap :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      coinc_egress_prompt_valid && egress_coinc_prompt_ready &&
      coinc_egress_prompt.single_b.time_stamp < coinc_egress_prompt.single_a.time_stamp);
  c_delayed_across_wrap :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      coinc_egress_delayed_valid && egress_coinc_delayed_ready &&
      coinc_egress_delayed.single_b.time_stamp < coinc_egress_delayed.single_a.time_stamp);
  c_delayed_negative_difference :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      coinc_egress_delayed_valid && egress_coinc_delayed_ready &&
      coinc_egress_delayed.time_difference[DT_W-1]);
  c_killed_kill_all :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      coinc_ctrl_events.killed != '0 && ctrl_coinc_cfg.policy == POLICY_KILL_ALL);
  c_killed_highest :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      coinc_ctrl_events.killed != '0 && ctrl_coinc_cfg.policy == POLICY_HIGHEST);

  // Backpressure
  c_prompt_queue_full_stalled :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      coinc_egress_prompt_valid && !egress_coinc_prompt_ready && !m_axis_tready);
  c_delayed_queue_full_long_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      stall_cycles_q >= LONG_STALL && coinc_egress_delayed_valid && !egress_coinc_delayed_ready);
  c_merge_held_long_stall :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
      stall_cycles_q >= LONG_STALL && merge_casc_single_valid && !casc_merge_single_ready);
  c_singles_list_drop :
  cover property (@(posedge clk) disable iff (!rst_sync_n) egress_ctrl_singles_drop);

endmodule
