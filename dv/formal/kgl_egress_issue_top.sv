// kgl_egress_issue at four blocks under free legal decisions and tready
module kgl_egress_issue_top
  import kgl_pkg::*;
(
    input logic       clk,
    input logic       decision_offer,
    input logic [2:0] decision_kind,
    input logic [1:0] decision_block,
    input logic       snap_long,
    input logic       tready
);

  localparam int unsigned NUM_BLOCKS = 4;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned ORDER_SLOTS = 8;
  localparam logic [7:0] FRAME_LENGTH = 8'(2 + 2 * NUM_BLOCKS);
  localparam logic [15:0] SNAP_MAGIC = 16'h5A9E;
  localparam logic [15:0] FRAME_MAGIC = 16'hF4A3;

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

  // Decisions of the five packet types, only while the issuer has room
  logic decision_ready;
  logic decision_valid;
  kgl_packet_e decision_type;
  logic [7:0] decision_length;
  kgl_snap_desc_t decision_desc;

  always_comb begin
    decision_type = kgl_packet_e'(decision_kind);
    decision_length = FRAME_LENGTH;
    decision_desc = '0;
    decision_desc.address = SNAP_ADDR_W'(16 * decision_block);
    decision_desc.length = snap_long ? SNAP_LEN_W'(2) : SNAP_LEN_W'(1);
    case (decision_type)
      PACKET_SINGLE:   decision_length = 8'd2;
      PACKET_PROMPT:   decision_length = 8'd3;
      PACKET_DELAYED:  decision_length = 8'd3;
      PACKET_SNAPSHOT: decision_length = 8'd1 + 8'(decision_desc.length);
      default:         decision_type = PACKET_FRAME_MARK;
    endcase
  end

  assign decision_valid = rst_n && decision_offer && decision_ready;

  // Queues and buffers answer a read in the next cycle with a word that
  // carries a tag counted per class and block
  logic prompt_read;
  logic delayed_read;
  logic singles_read;
  logic [1:0] singles_read_block;
  logic [NUM_BLOCKS-1:0] snap_read;
  logic [SNAP_ADDR_W-1:0] snap_address;
  logic [NUM_BLOCKS-1:0] snap_done;
  logic frame_read;
  logic [BLOCK_W:0] frame_word;
  logic frame_taken;

  logic [TAG_W-1:0] prompt_tag_q;
  logic [TAG_W-1:0] delayed_tag_q;
  logic [NUM_BLOCKS-1:0][TAG_W-1:0] single_tag_q;
  logic [2:0][63:0] prompt_beats_q;
  logic [2:0][63:0] delayed_beats_q;
  logic [1:0][63:0] single_beats_q;
  logic [NUM_BLOCKS-1:0][63:0] snap_data_q;
  logic [63:0] frame_data_q;

  function automatic logic [2:0][63:0] coinc_beats(input kgl_packet_e kind,
                                                   input logic [TAG_W-1:0] tag);
    logic [2:0][63:0] beats;
    beats = '0;
    beats[0][63:60] = kind;
    beats[0][59:52] = 8'd3;
    beats[0][31:26] = tag;
    beats[1][61:56] = tag;
    beats[2][29:24] = tag;
    return beats;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_tag_q  <= '0;
      delayed_tag_q <= '0;
      single_tag_q  <= '0;
    end else begin
      if (prompt_read) begin
        prompt_tag_q <= prompt_tag_q + 1'b1;
      end
      if (delayed_read) begin
        delayed_tag_q <= delayed_tag_q + 1'b1;
      end
      if (singles_read) begin
        single_tag_q[singles_read_block] <= single_tag_q[singles_read_block] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prompt_read) begin
      prompt_beats_q <= coinc_beats(PACKET_PROMPT, prompt_tag_q);
    end
    if (delayed_read) begin
      delayed_beats_q <= coinc_beats(PACKET_DELAYED, delayed_tag_q);
    end
    if (singles_read) begin
      single_beats_q <= '0;
      single_beats_q[0][63:60] <= PACKET_SINGLE;
      single_beats_q[0][59:52] <= 8'd2;
      single_beats_q[0][48:47] <= singles_read_block;
      single_beats_q[0][44:39] <= single_tag_q[singles_read_block];
      single_beats_q[1][5:0] <= single_tag_q[singles_read_block];
    end
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      if (snap_read[b]) begin
        snap_data_q[b] <= {SNAP_MAGIC, 38'd0, 2'(b), snap_address};
      end
    end
    if (frame_read) begin
      frame_data_q <= {FRAME_MAGIC, 42'd0, frame_word};
    end
  end

  logic [63:0] tdata;
  logic tvalid;
  logic tlast;

  kgl_egress_issue #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .decision_valid    (decision_valid),
      .decision_type     (decision_type),
      .decision_block    (decision_block),
      .decision_length   (decision_length),
      .decision_desc     (decision_desc),
      .decision_ready    (decision_ready),
      .prompt_read       (prompt_read),
      .prompt_beats      (prompt_beats_q),
      .delayed_read      (delayed_read),
      .delayed_beats     (delayed_beats_q),
      .singles_read      (singles_read),
      .singles_read_block(singles_read_block),
      .single_beats      (single_beats_q),
      .snap_read         (snap_read),
      .snap_address      (snap_address),
      .snap_data         (snap_data_q),
      .snap_done         (snap_done),
      .frame_number      (32'd7),
      .frame_time        (kgl_count_t'(5)),
      .frame_read        (frame_read),
      .frame_word        (frame_word),
      .frame_data        (frame_data_q),
      .frame_taken       (frame_taken),
      .m_axis_tdata      (tdata),
      .m_axis_tvalid     (tvalid),
      .m_axis_tlast      (tlast),
      .m_axis_tready     (tready)
  );

  // Decisions in order, with type, block and length
  typedef struct packed {
    kgl_packet_e packet_type;
    logic [1:0]  block;
    logic [7:0]  length;
  } order_t;

  order_t [ORDER_SLOTS-1:0] order_q;
  logic [2:0] order_in_q;
  logic [2:0] order_out_q;
  order_t expected;

  assign expected = order_q[order_out_q];

  // Stream observer
  logic beat_sent;
  logic stalled_q;
  logic [63:0] stalled_data_q;
  logic stalled_last_q;
  logic in_packet_q;
  order_t packet_q;
  logic [7:0] packet_beat_q;
  logic [TAG_W-1:0] packet_tag_q;
  logic [TAG_W-1:0] prompt_sent_q;
  logic [TAG_W-1:0] delayed_sent_q;
  logic [NUM_BLOCKS-1:0][TAG_W-1:0] single_sent_q;
  logic [TAG_W-1:0] header_tag;
  logic [TAG_W-1:0] expected_tag;
  logic header_matches;
  logic body_matches;

  assign beat_sent = tvalid && tready;

  always_comb begin
    header_tag   = tdata[31:26];
    expected_tag = '0;
    case (expected.packet_type)
      PACKET_PROMPT: expected_tag = prompt_sent_q;
      PACKET_DELAYED: expected_tag = delayed_sent_q;
      PACKET_SINGLE: begin
        header_tag   = tdata[44:39];
        expected_tag = single_sent_q[expected.block];
      end
      default: ;
    endcase
  end

  // A header is the next decision, with its length and block
  always_comb begin
    header_matches = (order_in_q != order_out_q) && (tdata[63:60] == expected.packet_type) &&
        (tdata[59:52] == expected.length) && (header_tag == expected_tag);
    case (expected.packet_type)
      PACKET_SINGLE, PACKET_SNAPSHOT:
      header_matches = header_matches && (tdata[51:47] == BLOCK_W'(expected.block));
      default: ;
    endcase
  end

  // Every body beat belongs to the packet of the last header
  always_comb begin
    case (packet_q.packet_type)
      PACKET_PROMPT, PACKET_DELAYED: begin
        if (packet_beat_q == 8'd1) begin
          body_matches = tdata == (64'(packet_tag_q) << 56);
        end else begin
          body_matches = tdata == (64'(packet_tag_q) << 24);
        end
      end
      PACKET_SINGLE: body_matches = tdata == 64'(packet_tag_q);
      PACKET_SNAPSHOT: begin
        body_matches = tdata == {SNAP_MAGIC, 38'd0, packet_q.block,
            SNAP_ADDR_W'(16 * packet_q.block) + SNAP_ADDR_W'(packet_beat_q - 8'd1)};
      end
      default: begin
        if (packet_beat_q == 8'd1) begin
          body_matches = tdata == {10'd0, 48'd5, 6'd0};
        end else begin
          body_matches = tdata == {FRAME_MAGIC, 42'd0, (BLOCK_W + 1)'(packet_beat_q - 8'd2)};
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_in_q     <= '0;
      order_out_q    <= '0;
      stalled_q      <= 1'b0;
      in_packet_q    <= 1'b0;
      packet_beat_q  <= '0;
      prompt_sent_q  <= '0;
      delayed_sent_q <= '0;
      single_sent_q  <= '0;
    end else begin
      if (decision_valid) begin
        order_in_q <= order_in_q + 1'b1;
      end
      stalled_q <= tvalid && !tready;
      if (beat_sent) begin
        in_packet_q   <= !tlast;
        packet_beat_q <= in_packet_q ? packet_beat_q + 1'b1 : 8'd1;
        if (!in_packet_q) begin
          order_out_q <= order_out_q + 1'b1;
          case (expected.packet_type)
            PACKET_PROMPT:  prompt_sent_q <= prompt_sent_q + 1'b1;
            PACKET_DELAYED: delayed_sent_q <= delayed_sent_q + 1'b1;
            PACKET_SINGLE:  single_sent_q[expected.block] <= single_sent_q[expected.block] + 1'b1;
            default:        ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    stalled_data_q <= tdata;
    stalled_last_q <= tlast;
    if (decision_valid) begin
      order_q[order_in_q].packet_type <= decision_type;
      order_q[order_in_q].block       <= decision_block;
      order_q[order_in_q].length      <= decision_length;
    end
    if (beat_sent && !in_packet_q) begin
      packet_q     <= expected;
      packet_tag_q <= header_tag;
    end
  end

  // AXI4-Stream: tvalid and the beat held until tready
  a_held_until_ready :
  assert property (@(posedge clk) !rst_n || !stalled_q ||
      (tvalid && (tdata == stalled_data_q) && (tlast == stalled_last_q)));

  // Packets in decision order, whole and never interleaved
  a_header :
  assert property (@(posedge clk) !rst_n || !beat_sent || in_packet_q ||
      (header_matches && !tlast));

  a_body :
  assert property (@(posedge clk) !rst_n || !beat_sent || !in_packet_q ||
      (body_matches && (tlast == (packet_beat_q + 1'b1 == packet_q.length))));

  // Nothing is sent that was not decided
  a_no_extra_packet :
  assert property (@(posedge clk) !rst_n || !tvalid || in_packet_q || (order_in_q != order_out_q));

  logic unused_outputs;
  assign unused_outputs = ^{snap_done, frame_taken};

endmodule
