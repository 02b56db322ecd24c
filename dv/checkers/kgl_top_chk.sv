// Assertions on the ports of kgl_top
module kgl_top_chk
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,

    // APB4
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [31:0] apb_prdata,
    input logic apb_pready,
    input logic apb_pslverr,

    // AXI4-Stream
    input logic [63:0] m_axis_tdata,
    input logic m_axis_tvalid,
    input logic m_axis_tlast,
    input logic m_axis_tready,

    // Reconfiguration drain
    input logic [NUM_BLOCKS-1:0] lane_ctrl_commit_ack,
    input logic [NUM_BLOCKS-1:0] lane_ctrl_apply,
    input logic [NUM_BLOCKS-1:0] build_ctrl_block_empty,

    // Admission clears
    input logic [NUM_BLOCKS-1:0] ctrl_admit_block_clear,
    input logic build_admit_single_valid,
    input logic [BLOCK_W-1:0] build_admit_single_block,
    input kgl_block_state_e [NUM_BLOCKS-1:0] lane_ctrl_state,
    input logic [NUM_BLOCKS-1:0] lane_build_hit_valid
);

  localparam int unsigned SINGLE_BEATS = 2;
  localparam int unsigned COINC_BEATS = 3;
  localparam int unsigned FRAME_BEATS = 2 + 2 * NUM_BLOCKS;
  localparam int unsigned SNAPSHOT_MAX_BEATS = 33;

  // Simulation starts from random state, so the checks that look at the past
  // or at handshakes out of reset wait for two clocks. The outputs are gated
  // with the reset, so the reset checks hold from the first clock.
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
  assign checking = started && rst_sync_n;

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !apb_pready && !m_axis_tvalid);

  // APB4
  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!checking) apb_pready |-> apb_psel && apb_penable);
  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!checking) apb_pslverr |-> apb_pready);
  a_no_pready_in_reset :
  assert property (@(posedge clk) !rst_sync_n |-> !apb_pready && !apb_pslverr);
  a_first_cycle_no_pready :
  assert property (@(posedge clk) started && rst_sync_n && !$past(rst_sync_n) |-> !apb_pready);

  // Master side, so a failure points at the testbench
  a_apb_request_held :
  assert property (@(posedge clk) disable iff (!checking)
      apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ));

  // AXI4-Stream hold
  a_no_tvalid_in_reset :
  assert property (@(posedge clk) !rst_sync_n |-> !m_axis_tvalid);
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_tdata_held :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  // Packet framing against the header length
  logic in_packet_q;
  logic [7:0] beat_q;
  logic [7:0] length_q;
  logic beat_accept;
  logic [3:0] header_type;
  logic [7:0] header_length;
  logic [7:0] beat_length;
  logic [7:0] beat_index;

  assign beat_accept = m_axis_tvalid && m_axis_tready;
  assign header_type = m_axis_tdata[63:60];
  assign header_length = m_axis_tdata[59:52];
  assign beat_length = in_packet_q ? length_q : header_length;
  assign beat_index = in_packet_q ? beat_q : 8'd0;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      in_packet_q <= 1'b0;
      beat_q <= '0;
      length_q <= '0;
    end else if (beat_accept) begin
      if (m_axis_tlast) begin
        in_packet_q <= 1'b0;
        beat_q <= '0;
      end else begin
        in_packet_q <= 1'b1;
        beat_q <= beat_index + 8'd1;
        length_q <= beat_length;
      end
    end
  end

  a_tlast_at_length :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_tvalid |-> m_axis_tlast == (beat_index == beat_length - 8'd1));
  a_header_length :
  assert property (@(posedge clk) disable iff (!checking)
      m_axis_tvalid && !in_packet_q |->
      (header_type == PACKET_SINGLE && header_length == 8'(SINGLE_BEATS)) ||
      (header_type == PACKET_PROMPT && header_length == 8'(COINC_BEATS)) ||
      (header_type == PACKET_DELAYED && header_length == 8'(COINC_BEATS)) ||
      (header_type == PACKET_SNAPSHOT && header_length >= 8'd2 &&
       header_length <= 8'(SNAPSHOT_MAX_BEATS)) ||
      (header_type == PACKET_FRAME_MARK && header_length == 8'(FRAME_BEATS)));

  // Known outputs once out of reset
  a_known_control :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(
      {apb_pready, apb_pslverr, m_axis_tvalid}
  ));
  a_known_prdata :
  assert property (@(posedge clk) disable iff (!checking) apb_pready |-> !$isunknown(apb_prdata));
  a_known_stream :
  assert property (@(posedge clk) disable iff (!checking) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tlast}
  ));

  // A block drained for a commit has nothing left in the block builder
  logic [NUM_BLOCKS-1:0] draining_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      draining_q <= '0;
    end else begin
      draining_q <= lane_ctrl_commit_ack | (draining_q & ~lane_ctrl_apply);
    end
  end

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    a_apply_after_drain :
    assert property (@(posedge clk) disable iff (!checking)
        lane_ctrl_apply[block] && draining_q[block] |-> build_ctrl_block_empty[block]);
  end

  // A clear of admission, after an apply or a relock, finds every earlier
  // single of its block past the bucket stage and none left in the builder
  localparam int unsigned BUCKET_STAGE = 6;
  logic [NUM_BLOCKS-1:0][BUCKET_STAGE-2:0] entered_q;
  logic [NUM_BLOCKS-1:0] entering;

  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      entering[block] = build_admit_single_valid && (build_admit_single_block == BLOCK_W'(block));
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      entered_q <= '0;
    end else begin
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        entered_q[block] <= {entered_q[block][BUCKET_STAGE-3:0], entering[block]};
      end
    end
  end

  // From the cycle after a relock shows, no hit leaves the lane until its
  // clear. Hits from before the lock loss have left by then, and the first
  // hit of the settle comes only long after the clear. A clear in the cycle
  // right after a relock belongs to an earlier relock 96 cycles before, so it
  // does not end the wait.
  logic [NUM_BLOCKS-1:0] unlocked_q;
  logic [NUM_BLOCKS-1:0] relock_shown_q;
  logic [NUM_BLOCKS-1:0] relock_waiting_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      unlocked_q <= '0;
      relock_shown_q <= '0;
      relock_waiting_q <= '0;
    end else begin
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        unlocked_q[block] <= lane_ctrl_state[block] == BLOCK_UNLOCKED;
        relock_shown_q[block] <= unlocked_q[block] && lane_ctrl_state[block] == BLOCK_SETTLE;
        if (unlocked_q[block] && lane_ctrl_state[block] == BLOCK_SETTLE) begin
          relock_waiting_q[block] <= 1'b1;
        end else if (ctrl_admit_block_clear[block] && !relock_shown_q[block]) begin
          relock_waiting_q[block] <= 1'b0;
        end
      end
    end
  end

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_clear
    a_clear_after_singles :
    assert property (@(posedge clk) disable iff (!checking)
        ctrl_admit_block_clear[block] |->
        build_ctrl_block_empty[block] && !entering[block] && (entered_q[block] == '0));
    a_relock_clear_before_hits :
    assert property (@(posedge clk) disable iff (!checking)
        relock_waiting_q[block] |-> !lane_build_hit_valid[block]);
  end

endmodule
