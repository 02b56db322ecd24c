// Assertions for kgl_egress
module kgl_egress_chk
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS        = 16,
    parameter  int unsigned COINC_QUEUE_DEPTH = 64,
    parameter  int unsigned SINGLES_DEPTH     = 8,
    parameter  int unsigned BEAT_BUFFER       = 8,
    localparam int unsigned COINC_COUNT_W     = $clog2(COINC_QUEUE_DEPTH + 1),
    localparam int unsigned SINGLES_COUNT_W   = $clog2(SINGLES_DEPTH + 1),
    localparam int unsigned INDEX_W           = $clog2(NUM_BLOCKS),
    localparam int unsigned DEFICIT_W         = 12
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                                  coinc_egress_prompt_valid,
    input kgl_coinc_t                            coinc_egress_prompt,
    input logic                                  egress_coinc_prompt_ready,
    input logic                                  coinc_egress_delayed_valid,
    input kgl_coinc_t                            coinc_egress_delayed,
    input logic                                  egress_coinc_delayed_ready,
    input kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_egress_share_cfg,
    input logic                 [NUM_BLOCKS-1:0] ctrl_egress_singles_enable,
    input logic                                  egress_ctrl_singles_drop,
    input logic                 [   BLOCK_W-1:0] egress_ctrl_singles_drop_block,
    input logic                 [NUM_BLOCKS-1:0] lane_egress_snap_valid,
    input logic                 [NUM_BLOCKS-1:0] egress_lane_snap_pop,
    input logic                 [NUM_BLOCKS-1:0] egress_lane_snap_read,
    input logic                                  ctrl_egress_frame_valid,
    input logic                                  egress_ctrl_frame_taken,
    input logic                                  egress_ctrl_frame_read,
    input logic                 [          63:0] m_axis_tdata,
    input logic                                  m_axis_tvalid,
    input logic                                  m_axis_tlast,
    input logic                                  m_axis_tready,

    // Internal state
    input logic [COINC_COUNT_W-1:0]                      prompt_occupancy,
    input logic                                          prompt_read,
    input logic [COINC_COUNT_W-1:0]                      delayed_occupancy,
    input logic                                          delayed_read,
    input logic                                          singles_in_valid,
    input logic [      BLOCK_W-1:0]                      singles_in_block_field,
    input logic                                          singles_write,
    input logic [   NUM_BLOCKS-1:0][SINGLES_COUNT_W-1:0] singles_occupancy,
    input logic [   NUM_BLOCKS-1:0][SINGLES_COUNT_W-1:0] singles_unclaimed,
    input logic                                          singles_read,
    input logic [      INDEX_W-1:0]                      singles_read_block,
    input logic                                          beat_push,
    input logic                                          beat_ready,

    // Block schedulers
    input logic                                 singles_claim,
    input logic [   INDEX_W-1:0]                singles_claim_block,
    input logic                                 singles_choice_ready,
    input logic                                 snap_choice,
    input logic [   INDEX_W-1:0]                snap_choice_block,
    input logic [NUM_BLOCKS-1:0][DEFICIT_W-1:0] snap_deficit
);

  localparam logic [7:0] FRAME_LENGTH = 8'(2 + 2 * NUM_BLOCKS);
  localparam int unsigned SNAP_WORDS_MAX = 32;

  // Stream handshake
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_tdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));
  // Under a random initial state the synchronized reset can start low with no
  // falling edge, so reset values are only checked once a reset edge was seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  a_tvalid_in_reset :
  assert property (@(posedge clk) reset_seen && !rst_n |-> !m_axis_tvalid);
  a_tvalid_first_cycle :
  assert property (@(posedge clk) reset_seen && rst_n && !$past(rst_n) |-> !m_axis_tvalid);
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axis_tvalid,
        egress_coinc_prompt_ready,
        egress_coinc_delayed_ready,
        egress_ctrl_singles_drop,
        egress_lane_snap_pop,
        egress_lane_snap_read,
        egress_ctrl_frame_taken,
        egress_ctrl_frame_read
      }
  ));
  a_known_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tlast}
  ));

  // Packet framing
  logic       in_packet_q;
  logic [7:0] beat_q;
  logic [7:0] length_q;
  logic [3:0] type_q;
  logic       beat_sent;
  logic       header;
  logic [3:0] header_type;
  logic [7:0] header_length;
  logic [7:0] beat_index;
  logic [3:0] beat_type;
  logic       length_legal;

  assign beat_sent     = m_axis_tvalid && m_axis_tready;
  assign header        = !in_packet_q;
  assign header_type   = m_axis_tdata[63:60];
  assign header_length = m_axis_tdata[59:52];
  assign beat_index    = header ? 8'd0 : beat_q;
  assign beat_type     = header ? header_type : type_q;

  always_comb begin
    case (header_type)
      PACKET_SINGLE: length_legal = header_length == 8'd2;
      PACKET_PROMPT: length_legal = header_length == 8'd3;
      PACKET_DELAYED: length_legal = header_length == 8'd3;
      PACKET_SNAPSHOT:
      length_legal = header_length >= 8'd2 && header_length <= 8'(SNAP_WORDS_MAX + 1);
      PACKET_FRAME_MARK: length_legal = header_length == FRAME_LENGTH;
      default: length_legal = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
      beat_q      <= '0;
      length_q    <= '0;
      type_q      <= '0;
    end else if (beat_sent) begin
      if (header) begin
        length_q <= header_length;
        type_q   <= header_type;
      end
      in_packet_q <= !m_axis_tlast;
      beat_q      <= m_axis_tlast ? 8'd0 : beat_index + 1'b1;
    end
  end

  a_header_legal :
  assert property (@(posedge clk) disable iff (!rst_n) beat_sent && header |-> length_legal);
  a_tlast_at_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_sent |-> m_axis_tlast == (beat_index + 1'b1 == (header ? header_length : length_q)));

  // Reserved bits are zero
  a_single_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_sent && beat_type == PACKET_SINGLE |->
      (beat_index == 0 ? m_axis_tdata[22:16] == '0 : m_axis_tdata[63:54] == '0));
  a_coinc_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_sent && (beat_type == PACKET_PROMPT || beat_type == PACKET_DELAYED) |->
      (beat_index == 0 ? m_axis_tdata[23:0] == '0 :
       beat_index == 1 ? m_axis_tdata[55:54] == '0 : m_axis_tdata[15:0] == '0));
  a_snapshot_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_sent && header && header_type == PACKET_SNAPSHOT |-> m_axis_tdata[40] == 1'b0);
  a_frame_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_sent && beat_type == PACKET_FRAME_MARK && beat_index < 2 |->
      (beat_index == 0 ? m_axis_tdata[51:32] == '0 :
       m_axis_tdata[63:54] == '0 && m_axis_tdata[5:0] == '0));

  // Coincidence queues never overflow, never underflow and never lose a record
  a_prompt_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      prompt_occupancy <= COINC_COUNT_W'(COINC_QUEUE_DEPTH));
  a_delayed_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      delayed_occupancy <= COINC_COUNT_W'(COINC_QUEUE_DEPTH));
  a_prompt_ready_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !egress_coinc_prompt_ready |-> prompt_occupancy == COINC_COUNT_W'(COINC_QUEUE_DEPTH));
  a_delayed_ready_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !egress_coinc_delayed_ready |-> delayed_occupancy == COINC_COUNT_W'(COINC_QUEUE_DEPTH));
  a_prompt_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) prompt_read |-> prompt_occupancy != '0);
  a_delayed_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) delayed_read |-> delayed_occupancy != '0);
  a_prompt_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_prompt_valid && !egress_coinc_prompt_ready |=>
      coinc_egress_prompt_valid && $stable(
      coinc_egress_prompt
  ));
  a_delayed_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_delayed_valid && !egress_coinc_delayed_ready |=>
      coinc_egress_delayed_valid && $stable(
      coinc_egress_delayed
  ));

  // Records accepted minus packets sent equals what the queue and the issuer hold
  localparam int unsigned IN_ISSUE_MAX = BEAT_BUFFER / 3 + 2;
  logic [31:0] prompt_in_q;
  logic [31:0] prompt_out_q;
  logic [31:0] delayed_in_q;
  logic [31:0] delayed_out_q;
  logic [31:0] prompt_held;
  logic [31:0] delayed_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_in_q   <= '0;
      prompt_out_q  <= '0;
      delayed_in_q  <= '0;
      delayed_out_q <= '0;
    end else begin
      if (coinc_egress_prompt_valid && egress_coinc_prompt_ready) begin
        prompt_in_q <= prompt_in_q + 1'b1;
      end
      if (coinc_egress_delayed_valid && egress_coinc_delayed_ready) begin
        delayed_in_q <= delayed_in_q + 1'b1;
      end
      if (beat_sent && header && header_type == PACKET_PROMPT) begin
        prompt_out_q <= prompt_out_q + 1'b1;
      end
      if (beat_sent && header && header_type == PACKET_DELAYED) begin
        delayed_out_q <= delayed_out_q + 1'b1;
      end
    end
  end

  assign prompt_held  = prompt_in_q - prompt_out_q;
  assign delayed_held = delayed_in_q - delayed_out_q;

  a_prompt_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      prompt_held >= 32'(prompt_occupancy) && prompt_held <= 32'(prompt_occupancy) + IN_ISSUE_MAX);
  a_delayed_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      delayed_held >= 32'(delayed_occupancy) && delayed_held <= 32'(delayed_occupancy) + IN_ISSUE_MAX);

  // Coincidence packets carry the accepted records in order
  localparam int unsigned RECORD_SLOTS = 128;
  localparam int unsigned SLOT_W = $clog2(RECORD_SLOTS);

  function automatic logic [63:0] record_beat(input kgl_coinc_t record, input kgl_packet_e kind,
                                              input logic [1:0] index);
    logic [63:0] beat;
    beat = '0;
    case (index)
      2'd0: begin
        beat[63:60] = kind;
        beat[59:52] = 8'd3;
        beat[51:46] = record.single_a.block;
        beat[45:40] = record.single_b.block;
        beat[39:24] = record.time_difference;
      end
      2'd1: begin
        beat[63:56] = record.single_a.crystal;
        beat[53:0]  = record.single_a.time_stamp;
      end
      default: begin
        beat[63:48] = record.single_a.energy;
        beat[47:32] = record.single_b.energy;
        beat[31:24] = record.single_b.crystal;
        beat[22:20] = record.single_a.flags[2:0];
        beat[18:16] = record.single_b.flags[2:0];
      end
    endcase
    return beat;
  endfunction

  kgl_coinc_t [RECORD_SLOTS-1:0] prompt_slot_q;
  kgl_coinc_t [RECORD_SLOTS-1:0] delayed_slot_q;
  logic [SLOT_W-1:0] prompt_slot_in_q;
  logic [SLOT_W-1:0] prompt_slot_out_q;
  logic [SLOT_W-1:0] delayed_slot_in_q;
  logic [SLOT_W-1:0] delayed_slot_out_q;
  logic prompt_beat;
  logic delayed_beat;

  assign prompt_beat  = beat_sent && beat_type == PACKET_PROMPT;
  assign delayed_beat = beat_sent && beat_type == PACKET_DELAYED;

  always_ff @(posedge clk) begin
    if (coinc_egress_prompt_valid && egress_coinc_prompt_ready) begin
      prompt_slot_q[prompt_slot_in_q] <= coinc_egress_prompt;
    end
    if (coinc_egress_delayed_valid && egress_coinc_delayed_ready) begin
      delayed_slot_q[delayed_slot_in_q] <= coinc_egress_delayed;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_slot_in_q   <= '0;
      prompt_slot_out_q  <= '0;
      delayed_slot_in_q  <= '0;
      delayed_slot_out_q <= '0;
    end else begin
      if (coinc_egress_prompt_valid && egress_coinc_prompt_ready) begin
        prompt_slot_in_q <= prompt_slot_in_q + 1'b1;
      end
      if (coinc_egress_delayed_valid && egress_coinc_delayed_ready) begin
        delayed_slot_in_q <= delayed_slot_in_q + 1'b1;
      end
      if (prompt_beat && m_axis_tlast) begin
        prompt_slot_out_q <= prompt_slot_out_q + 1'b1;
      end
      if (delayed_beat && m_axis_tlast) begin
        delayed_slot_out_q <= delayed_slot_out_q + 1'b1;
      end
    end
  end

  a_prompt_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      prompt_beat |-> prompt_slot_in_q != prompt_slot_out_q &&
      m_axis_tdata == record_beat(
      prompt_slot_q[prompt_slot_out_q], PACKET_PROMPT, beat_index[1:0]
  ));
  a_delayed_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      delayed_beat |-> delayed_slot_in_q != delayed_slot_out_q &&
      m_axis_tdata == record_beat(
      delayed_slot_q[delayed_slot_out_q], PACKET_DELAYED, beat_index[1:0]
  ));

  // A coincidence queue at its high-water mark is never passed by a lower
  // class. The scheduler's picks and the mark are read through hierarchical
  // names, to keep the bind unchanged.
  logic [6:0] prompt_unclaimed_q;
  logic [6:0] delayed_unclaimed_q;
  logic       coinc_at_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_unclaimed_q  <= '0;
      delayed_unclaimed_q <= '0;
    end else begin
      prompt_unclaimed_q <= prompt_unclaimed_q +
          7'(coinc_egress_prompt_valid && egress_coinc_prompt_ready) -
          7'(u_class_sched.prompt_take);
      delayed_unclaimed_q <= delayed_unclaimed_q +
          7'(coinc_egress_delayed_valid && egress_coinc_delayed_ready) -
          7'(u_class_sched.delayed_take);
    end
  end

  assign coinc_at_mark =
      (prompt_unclaimed_q != '0 && 7'(prompt_occupancy) >= u_prompt_queue.high_water) ||
      (delayed_unclaimed_q != '0 && 7'(delayed_occupancy) >= u_delayed_queue.high_water);

  a_coinc_not_displaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_at_mark |-> !u_class_sched.singles_take && !u_class_sched.snap_take);

  // Singles list: an enabled single is written or reported as a drop, and
  // only a full queue drops
  logic [INDEX_W-1:0] singles_in_block;
  logic               singles_in_enabled;
  logic               singles_in_full;

  assign singles_in_block = INDEX_W'(singles_in_block_field);
  assign singles_in_enabled = singles_in_valid && 32'(singles_in_block_field) < NUM_BLOCKS &&
                              ctrl_egress_singles_enable[singles_in_block];
  assign singles_in_full = singles_occupancy[singles_in_block] == SINGLES_COUNT_W'(SINGLES_DEPTH);

  a_single_written_or_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      singles_in_enabled |-> singles_write != singles_in_full);
  a_single_drop_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      singles_in_enabled && singles_in_full |=>
      egress_ctrl_singles_drop && egress_ctrl_singles_drop_block == $past(
      singles_in_block_field
  ));
  a_single_drop_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) egress_ctrl_singles_drop |-> $past(
      singles_in_enabled && singles_in_full
  ));
  a_singles_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      singles_read |-> singles_occupancy[singles_read_block] != '0);

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_block
    a_singles_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        singles_occupancy[b] <= SINGLES_COUNT_W'(SINGLES_DEPTH) &&
        singles_unclaimed[b] <= singles_occupancy[b]);
    a_snap_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        egress_lane_snap_pop[b] |-> lane_egress_snap_valid[b]);
    a_snap_read_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        egress_lane_snap_read[b] |-> lane_egress_snap_valid[b]);
  end

  // Snapshot and frame ports
  a_snap_read_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(egress_lane_snap_read));
  a_snap_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(egress_lane_snap_pop));
  a_snap_pop_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_lane_snap_pop != '0 |-> egress_lane_snap_pop == egress_lane_snap_read);
  a_frame_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_ctrl_frame_taken |-> ctrl_egress_frame_valid);
  a_frame_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_ctrl_frame_read |-> ctrl_egress_frame_valid);

  // The beat buffer never sees a push while full
  a_beat_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_ready);

  // Singles-list takes: whenever the choice queue has room and a block has an
  // unclaimed single, and only from such a block
  logic [NUM_BLOCKS-1:0] singles_waiting;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      singles_waiting[b] = singles_unclaimed[b] != '0;
    end
  end

  a_singles_take_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n)
      singles_claim == (singles_choice_ready && singles_waiting != '0));
  a_singles_take_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      singles_claim |-> 32'(singles_claim_block) < NUM_BLOCKS &&
      singles_waiting[singles_claim_block]);

  // Singles-list service bound. While a block has an unclaimed single, we count
  // the takes of the other blocks until it is taken. A weight change restarts
  // every count, because the bound holds from any round once weights are steady.
  localparam int unsigned SHARE_W = WEIGHT_W + INDEX_W + 1;

  logic [NUM_BLOCKS-1:0][WEIGHT_W-1:0] singles_weight;
  logic [NUM_BLOCKS-1:0][WEIGHT_W-1:0] singles_weight_last_q;
  logic [NUM_BLOCKS-1:0][WEIGHT_W-1:0] singles_share;
  logic [   SHARE_W-1:0]               singles_share_sum;
  logic                                singles_weight_changed;
  logic [NUM_BLOCKS-1:0][ SHARE_W-1:0] singles_passed;
  logic [NUM_BLOCKS-1:0][ SHARE_W-1:0] singles_passed_q;

  always_comb begin
    singles_share_sum = '0;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      singles_weight[b] = ctrl_egress_share_cfg[b].singles_weight;
      singles_share[b]  = (singles_weight[b] == '0) ? WEIGHT_W'(1) : singles_weight[b];
      singles_share_sum = singles_share_sum + SHARE_W'(singles_share[b]);
    end
  end

  assign singles_weight_changed = singles_weight != singles_weight_last_q;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      singles_passed[b] = (singles_weight_changed ? '0 : singles_passed_q[b]) +
          SHARE_W'(singles_claim && singles_claim_block != INDEX_W'(b));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      singles_weight_last_q <= '0;
      singles_passed_q      <= '0;
    end else begin
      singles_weight_last_q <= singles_weight;
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        if (!singles_waiting[b] || (singles_claim && singles_claim_block == INDEX_W'(b))) begin
          singles_passed_q[b] <= '0;
        end else begin
          singles_passed_q[b] <= singles_passed[b];
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_singles_bound
    a_singles_service_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        singles_waiting[b] |->
        singles_passed[b] <= singles_share_sum - SHARE_W'(singles_share[b]));
  end

  // Snapshot deficits. A round adds 8 * weight to deficits of at most 32
  // beats. After a weight change the larger weight is allowed until the
  // deficit has been spent down to 32 beats again.
  localparam logic [DEFICIT_W-1:0] SNAP_CARRY_MAX = DEFICIT_W'(SNAP_WORDS_MAX);

  logic [NUM_BLOCKS-1:0][WEIGHT_W-1:0] snap_share;
  logic [NUM_BLOCKS-1:0][WEIGHT_W-1:0] snap_allowed_q;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      snap_share[b] = (ctrl_egress_share_cfg[b].snapshot_weight == '0) ?
          WEIGHT_W'(1) : ctrl_egress_share_cfg[b].snapshot_weight;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_allowed_q <= '0;
    end else begin
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        if (snap_deficit[b] <= SNAP_CARRY_MAX || snap_share[b] > snap_allowed_q[b]) begin
          snap_allowed_q[b] <= snap_share[b];
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_snap_bound
    a_snap_deficit_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(snap_deficit[b]) <= 8 * 32'(snap_allowed_q[b]) + SNAP_WORDS_MAX);
  end

  // Snapshot blocks in flight, from the choice until two cycles after the pop
  logic [NUM_BLOCKS-1:0]                snap_in_flight_q;
  logic [NUM_BLOCKS-1:0]                snap_pop_delay1_q;
  logic [NUM_BLOCKS-1:0]                snap_pop_delay2_q;
  logic [NUM_BLOCKS-1:0][DEFICIT_W-1:0] snap_deficit_last_q;
  logic [NUM_BLOCKS-1:0]                snap_holding;
  logic                                 snap_round_started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_in_flight_q    <= '0;
      snap_pop_delay1_q   <= '0;
      snap_pop_delay2_q   <= '0;
      snap_deficit_last_q <= '0;
    end else begin
      snap_pop_delay1_q   <= egress_lane_snap_pop;
      snap_pop_delay2_q   <= snap_pop_delay1_q;
      snap_deficit_last_q <= snap_deficit;
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        if (snap_choice && snap_choice_block == INDEX_W'(b)) begin
          snap_in_flight_q[b] <= 1'b1;
        end else if (snap_pop_delay2_q[b]) begin
          snap_in_flight_q[b] <= 1'b0;
        end
      end
    end
  end

  // Only the quantum of a new round raises a deficit
  always_comb begin
    snap_round_started = 1'b0;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      snap_holding[b] = snap_in_flight_q[b] && snap_deficit[b] > SNAP_CARRY_MAX;
      snap_round_started = snap_round_started || snap_deficit[b] > snap_deficit_last_q[b];
    end
  end

  a_snap_round_held :
  assert property (@(posedge clk) disable iff (!rst_n) snap_holding != '0 |=> !snap_round_started);

endmodule
