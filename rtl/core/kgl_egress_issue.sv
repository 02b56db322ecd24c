// Packet issuer and AXI4-Stream master of the egress.
// Decisions wait in a two-entry queue, and the next one is loaded in the
// cycle the current packet issues its last beat, so packets follow each other
// without a gap. A beat is issued when the beat buffer has a free credit: the
// issue cycle starts the RAM or port read, the next cycle formats the beat,
// and the beat buffer feeds the output register.
module kgl_egress_issue
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS      = 16,
    parameter  int unsigned BEAT_BUFFER     = 8,
    localparam int unsigned INDEX_W         = $clog2(NUM_BLOCKS),
    localparam int unsigned PACKET_LENGTH_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Decisions
    input  logic                                 decision_valid,
    input  kgl_packet_e                          decision_type,
    input  logic           [        INDEX_W-1:0] decision_block,
    input  logic           [PACKET_LENGTH_W-1:0] decision_length,
    input  kgl_snap_desc_t                       decision_desc,
    output logic                                 decision_ready,

    // Queue reads, data in the next cycle
    output logic                     prompt_read,
    input  logic [        2:0][63:0] prompt_beats,
    output logic                     delayed_read,
    input  logic [        2:0][63:0] delayed_beats,
    output logic                     singles_read,
    output logic [INDEX_W-1:0]       singles_read_block,
    input  logic [        1:0][63:0] single_beats,

    // Snapshot packet buffers
    output logic [ NUM_BLOCKS-1:0]       snap_read,
    output logic [SNAP_ADDR_W-1:0]       snap_address,
    input  logic [ NUM_BLOCKS-1:0][63:0] snap_data,
    output logic [ NUM_BLOCKS-1:0]       snap_done,

    // Frame marks
    input  logic       [     31:0] frame_number,
    input  kgl_count_t             frame_time,
    output logic                   frame_read,
    output logic       [BLOCK_W:0] frame_word,
    input  logic       [     63:0] frame_data,
    output logic                   frame_taken,

    // AXI4-Stream master
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tvalid,
    output logic        m_axis_tlast,
    input  logic        m_axis_tready
);

  localparam int unsigned CREDIT_W = $clog2(BEAT_BUFFER + 1);
  localparam logic [CREDIT_W-1:0] CREDIT_LIMIT = CREDIT_W'(BEAT_BUFFER);
  localparam logic [PACKET_LENGTH_W-1:0] FRAME_LENGTH = PACKET_LENGTH_W'(2 + 2 * NUM_BLOCKS);

  typedef struct packed {
    kgl_packet_e                packet_type;
    logic [INDEX_W-1:0]         block;
    logic [PACKET_LENGTH_W-1:0] length;
    kgl_snap_desc_t             desc;
  } decision_t;

  typedef struct packed {
    logic        last;
    logic [63:0] data;
  } beat_t;

  // Decision queue
  decision_t       decision_in;
  decision_t       next;
  logic            next_valid;
  logic            next_take;
  logic      [1:0] decision_count_unused;
  logic            decision_full_unused;
  logic            decision_empty_unused;

  assign decision_in.packet_type = decision_type;
  assign decision_in.block       = decision_block;
  assign decision_in.length      = decision_length;
  assign decision_in.desc        = decision_desc;

  kgl_fifo #(
      .DEPTH(2),
      .WIDTH($bits(decision_t))
  ) u_decisions (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (decision_valid),
      .in_ready (decision_ready),
      .in_data  (decision_in),
      .out_valid(next_valid),
      .out_ready(next_take),
      .out_data (next),
      .count    (decision_count_unused),
      .full     (decision_full_unused),
      .empty    (decision_empty_unused)
  );

  // Current packet
  logic                              current_valid_q;
  kgl_packet_e                       current_type_q;
  logic        [        INDEX_W-1:0] current_block_q;
  logic        [PACKET_LENGTH_W-1:0] current_length_q;
  logic        [PACKET_LENGTH_W-1:0] current_beat_q;
  logic        [    SNAP_ADDR_W-1:0] current_address_q;
  logic        [     SNAP_LEN_W-1:0] current_pre_q;
  logic        [               39:0] current_trigger_q;
  logic                              credit_q;

  logic                              issue;
  logic                              issue_last;

  assign issue      = current_valid_q && credit_q;
  assign issue_last = issue && (current_beat_q == current_length_q - 1'b1);
  assign next_take  = next_valid && (!current_valid_q || issue_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q   <= 1'b0;
      current_type_q    <= PACKET_SINGLE;
      current_block_q   <= '0;
      current_length_q  <= '0;
      current_beat_q    <= '0;
      current_address_q <= '0;
      current_pre_q     <= '0;
      current_trigger_q <= '0;
    end else begin
      if (next_take) begin
        current_valid_q   <= 1'b1;
        current_type_q    <= next.packet_type;
        current_block_q   <= next.block;
        current_length_q  <= next.length;
        current_beat_q    <= '0;
        current_address_q <= next.desc.address;
        current_pre_q     <= next.desc.pre;
        current_trigger_q <= next.desc.trigger_count;
      end else if (issue_last) begin
        current_valid_q <= 1'b0;
      end else if (issue) begin
        current_beat_q <= current_beat_q + 1'b1;
        if (current_beat_q != '0) begin
          current_address_q <= current_address_q + 1'b1;
        end
      end
    end
  end

  // Reads of the issued beat
  logic snap_word;
  logic frame_counter_word;

  assign snap_word = issue && current_type_q == PACKET_SNAPSHOT && current_beat_q != '0;
  assign frame_counter_word = issue && current_type_q == PACKET_FRAME_MARK && current_beat_q > PACKET_LENGTH_W'(1);

  assign prompt_read = issue && current_type_q == PACKET_PROMPT && current_beat_q == '0;
  assign delayed_read = issue && current_type_q == PACKET_DELAYED && current_beat_q == '0;
  assign singles_read = issue && current_type_q == PACKET_SINGLE && current_beat_q == '0;
  assign singles_read_block = current_block_q;
  assign snap_address = current_address_q;
  assign frame_read = frame_counter_word;
  assign frame_word = (BLOCK_W + 1)'(current_beat_q - PACKET_LENGTH_W'(2));

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      snap_read[b] = snap_word && current_block_q == INDEX_W'(b);
      snap_done[b] = issue_last && current_type_q == PACKET_SNAPSHOT &&
                     current_block_q == INDEX_W'(b);
    end
  end

  // The mark is released one cycle after its last counter read
  logic frame_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_taken_q <= 1'b0;
    end else begin
      frame_taken_q <= issue_last && current_type_q == PACKET_FRAME_MARK;
    end
  end

  assign frame_taken = frame_taken_q;

  // Format stage
  logic                              format_valid_q;
  kgl_packet_e                       format_type_q;
  logic        [        INDEX_W-1:0] format_block_q;
  logic        [PACKET_LENGTH_W-1:0] format_length_q;
  logic        [PACKET_LENGTH_W-1:0] format_beat_q;
  logic                              format_last_q;
  logic        [     SNAP_LEN_W-1:0] format_pre_q;
  logic        [               39:0] format_trigger_q;
  beat_t                             format_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_valid_q   <= 1'b0;
      format_type_q    <= PACKET_SINGLE;
      format_block_q   <= '0;
      format_length_q  <= '0;
      format_beat_q    <= '0;
      format_last_q    <= 1'b0;
      format_pre_q     <= '0;
      format_trigger_q <= '0;
    end else begin
      format_valid_q <= issue;
      if (issue) begin
        format_type_q    <= current_type_q;
        format_block_q   <= current_block_q;
        format_length_q  <= current_length_q;
        format_beat_q    <= current_beat_q;
        format_last_q    <= issue_last;
        format_pre_q     <= current_pre_q;
        format_trigger_q <= current_trigger_q;
      end
    end
  end

  always_comb begin
    format_beat.last = format_last_q;
    format_beat.data = '0;
    case (format_type_q)
      PACKET_SINGLE: begin
        format_beat.data = single_beats[format_beat_q[0]];
      end
      PACKET_PROMPT: begin
        format_beat.data = prompt_beats[format_beat_q[1:0]];
      end
      PACKET_DELAYED: begin
        format_beat.data = delayed_beats[format_beat_q[1:0]];
      end
      PACKET_SNAPSHOT: begin
        if (format_beat_q == '0) begin
          format_beat.data[63:60] = PACKET_SNAPSHOT;
          format_beat.data[59:52] = format_length_q;
          format_beat.data[51:47] = BLOCK_W'(format_block_q);
          format_beat.data[46:41] = format_pre_q;
          format_beat.data[39:0]  = format_trigger_q;
        end else begin
          format_beat.data = snap_data[format_block_q];
        end
      end
      default: begin
        if (format_beat_q == '0) begin
          format_beat.data[63:60] = PACKET_FRAME_MARK;
          format_beat.data[59:52] = FRAME_LENGTH;
          format_beat.data[31:0]  = frame_number;
        end else if (format_beat_q == PACKET_LENGTH_W'(1)) begin
          format_beat.data[TIME_W-1:FRACTION_W] = frame_time;
        end else begin
          format_beat.data = frame_data;
        end
      end
    endcase
  end

  // Beat buffer
  beat_t                beat_head;
  logic                 beat_valid;
  logic                 beat_pop;
  // Credits keep the buffer from filling, so only the checker looks at this
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 beat_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [CREDIT_W-1:0] beat_count_unused;
  logic                 beat_full_unused;
  logic                 beat_empty_unused;

  kgl_fifo #(
      .DEPTH(BEAT_BUFFER),
      .WIDTH($bits(beat_t))
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (format_valid_q),
      .in_ready (beat_ready),
      .in_data  (format_beat),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat_head),
      .count    (beat_count_unused),
      .full     (beat_full_unused),
      .empty    (beat_empty_unused)
  );

  // Output register
  logic        tvalid_q;
  logic        tlast_q;
  logic [63:0] tdata_q;
  logic        output_free;

  assign output_free = !tvalid_q || m_axis_tready;
  assign beat_pop    = beat_valid && output_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      tlast_q  <= 1'b0;
      tdata_q  <= '0;
    end else if (output_free) begin
      tvalid_q <= beat_valid;
      if (beat_valid) begin
        tlast_q <= beat_head.last;
        tdata_q <= beat_head.data;
      end
    end
  end

  assign m_axis_tvalid = tvalid_q;
  assign m_axis_tlast  = tlast_q;
  assign m_axis_tdata  = tdata_q;

  // Credits count every beat from issue until the sink takes it
  logic [CREDIT_W-1:0] in_flight_q;
  logic [CREDIT_W-1:0] in_flight_next;
  logic                beat_sent;

  assign beat_sent = tvalid_q && m_axis_tready;

  always_comb begin
    in_flight_next = in_flight_q;
    if (issue && !beat_sent) begin
      in_flight_next = in_flight_q + 1'b1;
    end else if (!issue && beat_sent) begin
      in_flight_next = in_flight_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      credit_q    <= 1'b0;
    end else begin
      in_flight_q <= in_flight_next;
      credit_q    <= in_flight_next < CREDIT_LIMIT;
    end
  end

endmodule
