// Send side of the cascade port.
// Every released single takes the next sequence number and waits in the send
// FIFO, or is dropped and counted when the FIFO is full. Packets leave as two
// beats, and a progress packet takes the next packet boundary after each
// period of 64 cycles. The progress and sequence number it carries are taken
// from the FIFO head one cycle before the packet starts, which is safe because
// two packet starts are always at least two cycles apart.
module kgl_cascade_send
  import kgl_pkg::*;
#(
    // The global block comes formed, so NUM_BLOCKS is only kept for a
    // parameter list like that of the other cascade units
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned NUM_BLOCKS = 16
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,

    input kgl_casc_cfg_t cfg,
    input logic          local_idle,

    // Released singles and merge progress
    input logic             release_valid,
    input kgl_ring_single_t release_single,
    input kgl_time_t        progress,

    // Board link
    output logic [63:0] m_casc_tdata,
    output logic        m_casc_tvalid,
    output logic        m_casc_tlast,
    input  logic        m_casc_tready,

    // Counter events
    output logic event_tx_single,
    output logic event_tx_drop,

    output logic idle
);

  localparam int unsigned DEPTH = CASC_SEND_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned PERIOD_W = $clog2(CASC_PROGRESS_PERIOD);
  localparam logic [3:0] PACKET_BEATS = 4'd2;

  typedef struct packed {
    logic [CASC_SEQ_W-1:0] sequence_number;
    kgl_ring_single_t      single;
  } entry_t;

  // Numbering, from 0 again whenever ENABLE is clear
  logic   [  CASC_SEQ_W-1:0] sequence_q;
  logic                      start_q;
  logic                      take;
  logic                      push;
  logic                      event_single_q;
  logic                      event_drop_q;

  // Send FIFO
  entry_t                    fifo_q         [DEPTH];
  logic   [       PTR_W-1:0] write_ptr_q;
  logic   [       PTR_W-1:0] read_ptr_q;
  logic   [     COUNT_W-1:0] count_q;
  logic                      pop;
  logic                      fifo_empty;
  logic                      fifo_full;
  entry_t                    fifo_head;

  // The slack is used on the receive side only
  logic   [CASC_SLACK_W-1:0] slack_unused;
  assign slack_unused = cfg.slack;

  assign take = release_valid && cfg.enable;
  assign fifo_empty = count_q == '0;
  assign fifo_full = count_q == COUNT_W'(DEPTH);
  assign push = take && !fifo_full;
  assign fifo_head = fifo_q[read_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_q     <= '0;
      start_q        <= 1'b1;
      event_single_q <= 1'b0;
      event_drop_q   <= 1'b0;
    end else begin
      event_single_q <= take;
      event_drop_q   <= take && fifo_full;
      if (!cfg.enable) begin
        sequence_q <= '0;
        start_q    <= 1'b1;
      end else if (take) begin
        sequence_q <= sequence_q + 1'b1;
        start_q    <= 1'b0;
      end
    end
  end

  assign event_tx_single = event_single_q;
  assign event_tx_drop   = event_drop_q;

  // FIFO pointers, emptied while ENABLE is clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (!cfg.enable) begin
      read_ptr_q <= write_ptr_q;
      count_q    <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      fifo_q[write_ptr_q] <= '{sequence_number: sequence_q, single: release_single};
    end
  end

  // Progress snapshot
  // P is delayed by one cycle, the write-to-head latency of the FIFO, so that
  // it never covers a single that is on its way in.
  kgl_time_t                  progress_q;
  logic                       head_after;
  kgl_time_t                  snapshot_progress_q;
  logic      [CASC_SEQ_W-1:0] snapshot_sequence_q;
  logic                       snapshot_start_q;
  logic      [           1:0] start_packets_q;

  assign head_after = time_before(progress_q, fifo_head.single.time_stamp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_q          <= '0;
      snapshot_progress_q <= '0;
      snapshot_sequence_q <= '0;
      snapshot_start_q    <= 1'b1;
    end else begin
      progress_q <= progress;
      if (fifo_empty) begin
        snapshot_progress_q <= progress_q;
        snapshot_sequence_q <= sequence_q;
      end else begin
        snapshot_progress_q <= head_after ? progress_q : fifo_head.single.time_stamp - 1'b1;
        snapshot_sequence_q <= fifo_head.sequence_number;
      end
      snapshot_start_q <= start_q;
    end
  end

  // Progress period
  // A progress packet is due as soon as ENABLE is set or reset ends, and it
  // carries START even when a single was numbered in the cycles before it.
  // The receiver thus learns of the new numbering ahead of its first single.
  // After reset we send two, because a reset can cut a packet on the link and
  // the receiver then joins the first one to the cut beats. The snapshot needs
  // two cycles after reset to hold a real P.
  logic [PERIOD_W-1:0] period_q;
  logic                progress_due_q;
  logic [         1:0] settle_q;
  logic                start_progress;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 2'd2;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q        <= '0;
      progress_due_q  <= 1'b1;
      start_packets_q <= 2'd2;
    end else if (!cfg.enable) begin
      period_q       <= '0;
      progress_due_q <= 1'b1;
      if (start_packets_q == '0) begin
        start_packets_q <= 2'd1;
      end
    end else begin
      if (start_progress && start_packets_q != '0) begin
        start_packets_q <= start_packets_q - 1'b1;
      end
      period_q <= period_q + 1'b1;
      if (period_q == '1) begin
        progress_due_q <= 1'b1;
      end else if (start_progress) begin
        progress_due_q <= start_packets_q == 2'd2;
      end
    end
  end

  // Packet start
  logic        out_valid_q;
  logic        out_last_q;
  logic [63:0] out_data_q;
  logic        out_single_q;
  logic [63:0] packet_header_q;
  logic [47:0] packet_last_q;
  logic        boundary;
  logic        start_single;
  logic        start_packet;
  logic [63:0] header;
  logic [47:0] last;
  logic [15:0] check_code;

  assign boundary = !out_valid_q || (m_casc_tready && out_last_q);
  assign start_progress = boundary && cfg.enable && progress_due_q && (settle_q == '0);
  assign start_single = boundary && cfg.enable && !progress_due_q && !fifo_empty;
  assign start_packet = start_progress || start_single;
  assign pop = start_single;

  always_comb begin
    header = '0;
    last   = '0;
    if (progress_due_q) begin
      header[63:60] = CASC_PACKET_PROGRESS;
      header[59:56] = PACKET_BEATS;
      header[55:40] = snapshot_sequence_q;
      header[39:24] = cfg.digest;
      header[23]    = local_idle;
      header[22]    = cfg.position;
      header[21]    = snapshot_start_q || (start_packets_q != '0);
      header[5:0]   = snapshot_progress_q[TIME_W-1-:6];
      last          = snapshot_progress_q[47:0];
    end else begin
      header[63:60] = CASC_PACKET_SINGLE;
      header[59:56] = PACKET_BEATS;
      header[55:40] = fifo_head.sequence_number;
      header[39:34] = fifo_head.single.block;
      header[33:26] = fifo_head.single.crystal;
      header[25:22] = fifo_head.single.flags;
      header[21:6]  = fifo_head.single.energy;
      header[5:0]   = fifo_head.single.time_stamp[TIME_W-1-:6];
      last          = fifo_head.single.time_stamp[47:0];
    end
  end

  // Check code of the held packet, ready for its second beat
  assign check_code = casc_crc16_packet(packet_header_q, packet_last_q);

  // Beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_last_q   <= 1'b0;
      out_single_q <= 1'b0;
    end else if (start_packet) begin
      out_valid_q  <= 1'b1;
      out_last_q   <= 1'b0;
      out_single_q <= start_single;
    end else if (out_valid_q && m_casc_tready) begin
      out_valid_q <= !out_last_q;
      out_last_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_packet) begin
      out_data_q      <= header;
      packet_header_q <= header;
      packet_last_q   <= last;
    end else if (out_valid_q && !out_last_q && m_casc_tready) begin
      out_data_q <= {check_code, packet_last_q};
    end
  end

  assign m_casc_tdata = out_data_q;
  assign m_casc_tvalid = out_valid_q;
  assign m_casc_tlast = out_last_q;

  assign idle = fifo_empty && !(out_valid_q && out_single_q);

endmodule
