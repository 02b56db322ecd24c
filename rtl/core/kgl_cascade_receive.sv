// Receive side of the cascade port.
// Beats are gathered up to tlast, and the packet is checked one stage later
// (check code, type, length, split check and block). A third stage compares
// the sequence number with the expected one, counts the missing singles,
// opens lost-run and restart gaps, keeps Pr, S, SPLIT and PEER_IDLE, and
// writes good singles into the receive FIFO. s_casc_tready follows a count of
// the singles stored and in flight, so the FIFO can never overflow.
module kgl_cascade_receive
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    input kgl_casc_cfg_t cfg,
    input kgl_count_t    now,
    input logic          restart,

    // Board link
    input  logic [63:0] s_casc_tdata,
    input  logic        s_casc_tvalid,
    input  logic        s_casc_tlast,
    output logic        s_casc_tready,

    // Receive FIFO head
    output logic             head_valid,
    output kgl_ring_single_t head,
    input  logic             head_pop,

    // Remote progress, stream bound and gaps
    output logic      remote_progress_valid,
    output kgl_time_t remote_progress,
    output kgl_time_t stream_bound,
    output logic      gap_valid,
    output kgl_time_t gap_first,
    output kgl_time_t gap_last,

    // Counter events and status
    output logic                event_rx_error,
    output logic [CASC_SEQ_W:0] event_rx_lost,
    output logic                split,
    output logic                peer_idle,

    output logic idle
);

  localparam int unsigned DEPTH = CASC_RECEIVE_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned SILENCE_W = $clog2(CASC_PEER_IDLE_CYCLES);
  localparam logic [3:0] PACKET_BEATS = 4'd2;
  localparam logic [RING_BLOCK_W:0] BLOCKS = (RING_BLOCK_W + 1)'(NUM_BLOCKS);
  localparam logic [RING_BLOCK_W:0] RING_BLOCKS = (RING_BLOCK_W + 1)'(2 * NUM_BLOCKS);
  localparam int unsigned HORIZON_OFFSET = MERGE_BOUND - CASC_SPLIT_MARGIN + 1;

  // Time base bounds
  // The split horizon is registered, so it lags the count by a cycle, a
  // small fraction of its 4-sample margin.
  kgl_count_t horizon_count_q;
  kgl_time_t horizon_time;
  kgl_time_t horizon_start_q;

  // The slack is the ring merge's, the receive side has no use for it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CASC_SLACK_W-1:0] slack_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign slack_unused = cfg.slack;

  assign horizon_time = {horizon_count_q, {FRACTION_W{1'b1}}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_count_q <= '0;
      horizon_start_q <= '0;
    end else begin
      horizon_count_q <= now - kgl_count_t'(HORIZON_OFFSET);
      horizon_start_q <= {now - kgl_count_t'(MERGE_BOUND), FRACTION_W'(0)};
    end
  end

  // Beat gathering
  logic        ready_q;
  logic        accept;
  logic        header_beat;
  logic [ 1:0] beats_q;
  logic [63:0] header_q;
  logic        header_single_q;
  logic        reserve;
  logic        packet_valid_s1;
  logic        packet_two_s1;
  logic        packet_reserved_s1;
  logic [63:0] packet_header_s1;
  logic [63:0] packet_last_s1;

  assign accept = s_casc_tvalid && ready_q;
  assign header_beat = beats_q == '0;
  assign reserve = accept && header_beat && (s_casc_tdata[63:60] == CASC_PACKET_SINGLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q            <= '0;
      header_single_q    <= 1'b0;
      packet_valid_s1    <= 1'b0;
      packet_two_s1      <= 1'b0;
      packet_reserved_s1 <= 1'b0;
    end else begin
      packet_valid_s1 <= accept && s_casc_tlast;
      if (accept && s_casc_tlast) begin
        beats_q            <= '0;
        packet_two_s1      <= beats_q == 2'd1;
        packet_reserved_s1 <= header_beat ? reserve : header_single_q;
      end else if (accept) begin
        beats_q <= (beats_q == '1) ? beats_q : beats_q + 1'b1;
      end
      if (reserve) begin
        header_single_q <= 1'b1;
      end else if (accept && header_beat) begin
        header_single_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && header_beat) begin
      header_q <= s_casc_tdata;
    end
    if (accept && s_casc_tlast) begin
      packet_header_s1 <= header_beat ? s_casc_tdata : header_q;
      packet_last_s1   <= s_casc_tdata;
    end
  end

  // Packet checks
  kgl_time_t                    packet_time;
  logic      [             3:0] packet_type;
  logic      [RING_BLOCK_W-1:0] packet_block;
  logic      [            15:0] packet_check_code;
  logic                         packet_good;
  logic                         packet_peer_block;
  logic                         packet_pass;

  assign packet_time = {packet_header_s1[5:0], packet_last_s1[47:0]};
  assign packet_type = packet_header_s1[63:60];
  assign packet_block = packet_header_s1[39:34];
  assign packet_check_code = casc_crc16_packet(packet_header_s1, packet_last_s1[47:0]);
  assign packet_good = (packet_check_code == packet_last_s1[63:48]) && packet_two_s1 &&
      (packet_header_s1[59:56] == PACKET_BEATS) &&
      (packet_type == CASC_PACKET_SINGLE || packet_type == CASC_PACKET_PROGRESS);
  assign packet_peer_block = cfg.position ? ({1'b0, packet_block} < BLOCKS) :
      ({1'b0, packet_block} >= BLOCKS && {1'b0, packet_block} < RING_BLOCKS);
  assign packet_pass = !time_before(
      horizon_time, packet_time
  ) && (packet_header_s1[39:24] == cfg.digest) && (packet_header_s1[22] != cfg.position);

  logic                              valid_s2;
  logic                              good_s2;
  logic                              single_s2;
  logic                              reserved_s2;
  logic             [CASC_SEQ_W-1:0] sequence_s2;
  kgl_time_t                         time_s2;
  kgl_time_t                         time_next_s2;
  logic                              pass_s2;
  logic                              start_s2;
  logic                              idle_s2;
  logic                              peer_block_s2;
  kgl_ring_single_t                  single_fields_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2    <= 1'b0;
      good_s2     <= 1'b0;
      reserved_s2 <= 1'b0;
    end else begin
      valid_s2    <= packet_valid_s1;
      good_s2     <= packet_valid_s1 && packet_good;
      reserved_s2 <= packet_valid_s1 && packet_reserved_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (packet_valid_s1) begin
      single_s2                   <= packet_type == CASC_PACKET_SINGLE;
      sequence_s2                 <= packet_header_s1[55:40];
      time_s2                     <= packet_time;
      time_next_s2                <= packet_time + 1'b1;
      pass_s2                     <= packet_pass;
      start_s2                    <= packet_header_s1[21];
      idle_s2                     <= packet_header_s1[23];
      peer_block_s2               <= packet_peer_block;
      single_fields_s2.time_stamp <= packet_time;
      single_fields_s2.block      <= packet_block;
      single_fields_s2.crystal    <= packet_header_s1[33:26];
      single_fields_s2.flags      <= packet_header_s1[25:22];
      single_fields_s2.energy     <= packet_header_s1[21:6];
    end
  end

  // Sequence, gaps, Pr, S and SPLIT
  // Reset, the rise of ENABLE and a restart forget the expected number and Pr
  // and put S at the local horizon, below which no single released after them
  // can lie. Taking the floor instead would make a time-out gap of the span
  // before the sync, which a long DELAY shifts into the new run. The horizon
  // is registered off the time base port for timing, so S is set a cycle
  // after the clear, from the count of the clear cycle. A single taken in
  // between only leaves S lower, which can widen a gap but never hides one.
  logic                       enable_q;
  logic                       clear_state;
  logic                       clear_q;
  logic                       take_single;
  logic                       take_progress;
  logic      [CASC_SEQ_W-1:0] sequence_difference;
  logic      [CASC_SEQ_W-1:0] missing;
  logic                       write;

  logic                       expected_valid_q;
  logic      [CASC_SEQ_W-1:0] expected_q;
  logic                       split_q;
  logic                       progress_valid_q;
  kgl_time_t                  progress_q;
  kgl_time_t                  progress_next_q;
  kgl_time_t                  single_time_q;
  kgl_time_t                  bound_q;
  logic                       gap_valid_q;
  kgl_time_t                  gap_first_q;
  kgl_time_t                  gap_last_q;
  logic                       error_q;
  logic      [  CASC_SEQ_W:0] lost_q;

  assign clear_state = restart || (cfg.enable && !enable_q);
  assign take_single = good_s2 && cfg.enable && single_s2;
  assign take_progress = good_s2 && cfg.enable && !single_s2;
  assign sequence_difference = sequence_s2 - expected_q;
  assign missing = expected_valid_q ? sequence_difference : '0;
  assign write = take_single && !split_q && peer_block_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q         <= 1'b0;
      clear_q          <= 1'b0;
      expected_valid_q <= 1'b0;
      expected_q       <= '0;
      split_q          <= 1'b0;
      progress_valid_q <= 1'b0;
      progress_q       <= '0;
      progress_next_q  <= '0;
      single_time_q    <= '0;
      bound_q          <= '0;
      gap_valid_q      <= 1'b0;
      gap_first_q      <= '0;
      gap_last_q       <= '0;
      error_q          <= 1'b0;
      lost_q           <= '0;
    end else begin
      enable_q <= cfg.enable;
      clear_q <= clear_state;
      gap_valid_q <= 1'b0;
      error_q     <= valid_s2 && (!good_s2 || !cfg.enable || (take_single && !split_q &&
          !peer_block_s2));
      lost_q <= '0;

      // Singles
      if (take_single) begin
        expected_valid_q <= 1'b1;
        expected_q       <= sequence_s2 + 1'b1;
        if (split_q) begin
          lost_q <= {1'b0, missing} + 1'b1;
        end else begin
          lost_q        <= {1'b0, missing};
          single_time_q <= time_s2;
          bound_q       <= time_before(time_s2, progress_next_q) ? progress_next_q : time_s2;
          gap_valid_q   <= missing != '0;
          gap_first_q   <= bound_q;
          gap_last_q    <= time_s2;
        end
      end

      // Progress and the split check
      if (take_progress) begin
        expected_valid_q <= 1'b1;
        expected_q       <= sequence_s2;
        lost_q           <= start_s2 ? '0 : {1'b0, missing};
        gap_valid_q      <= start_s2 || (missing != '0);
        gap_first_q      <= bound_q;
        gap_last_q       <= horizon_time;
        split_q          <= !pass_s2;
        if (pass_s2) begin
          progress_valid_q <= 1'b1;
          progress_q <= time_s2;
          progress_next_q <= time_next_s2;
          bound_q <= time_before(single_time_q, time_next_s2) ? time_next_s2 : single_time_q;
        end
      end

      if (!cfg.enable) begin
        split_q <= 1'b0;
      end
      if (clear_state) begin
        expected_valid_q <= 1'b0;
        progress_valid_q <= 1'b0;
      end
      if (clear_q) begin
        progress_next_q <= horizon_start_q;
        single_time_q   <= horizon_start_q;
        bound_q         <= horizon_start_q;
      end
    end
  end

  assign remote_progress_valid = progress_valid_q;
  assign remote_progress       = progress_q;
  assign stream_bound          = bound_q;
  assign gap_valid             = gap_valid_q;
  assign gap_first             = gap_first_q;
  assign gap_last              = gap_last_q;
  assign event_rx_error        = error_q;
  assign event_rx_lost         = lost_q;
  assign split                 = split_q;

  // PEER_IDLE
  logic                 peer_idle_q;
  logic [SILENCE_W-1:0] silence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_idle_q <= 1'b0;
      silence_q   <= '0;
    end else if (!cfg.enable) begin
      peer_idle_q <= 1'b0;
      silence_q   <= '0;
    end else if (take_progress) begin
      peer_idle_q <= idle_s2;
      silence_q   <= '0;
    end else if (silence_q == '1) begin
      peer_idle_q <= 1'b0;
    end else begin
      silence_q <= silence_q + 1'b1;
    end
  end

  assign peer_idle = peer_idle_q;

  // Receive FIFO, emptied while ENABLE is clear
  kgl_ring_single_t               fifo_q        [DEPTH];
  logic             [  PTR_W-1:0] write_ptr_q;
  logic             [  PTR_W-1:0] read_ptr_q;
  logic             [COUNT_W-1:0] count_q;
  logic             [COUNT_W-1:0] reserved_q;
  logic                           pop;
  logic             [COUNT_W-1:0] count_next;
  logic             [COUNT_W-1:0] reserved_next;

  assign pop = head_pop && (count_q != '0);
  assign count_next = cfg.enable ? count_q + COUNT_W'(write) - COUNT_W'(pop) : '0;
  assign reserved_next = reserved_q + COUNT_W'(reserve) - COUNT_W'(reserved_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      reserved_q  <= '0;
      ready_q     <= 1'b0;
    end else begin
      if (!cfg.enable) begin
        read_ptr_q <= write_ptr_q;
      end else begin
        if (write) begin
          write_ptr_q <= write_ptr_q + 1'b1;
        end
        if (pop) begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
      end
      count_q <= count_next;
      reserved_q <= reserved_next;
      ready_q    <= !cfg.enable ||
          ((COUNT_W + 1)'(count_next) + (COUNT_W + 1)'(reserved_next) < (COUNT_W + 1)'(DEPTH));
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      fifo_q[write_ptr_q] <= single_fields_s2;
    end
  end

  assign s_casc_tready = ready_q;
  assign head_valid    = count_q != '0;
  assign head          = fifo_q[read_ptr_q];
  assign idle          = (count_q == '0) && (reserved_q == '0);

endmodule
