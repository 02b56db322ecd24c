// Cascade port
// Every single the merge releases gets its global block and goes both to the
// send side, for the other chip, and to the hold FIFO of the ring merge. The
// ring merge puts the held local singles and the received remote singles into
// one stream in (time, global block) order for kgl_coinc.
module kgl_cascade
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    input kgl_casc_cfg_t  ctrl_casc_cfg,
    input kgl_coinc_cfg_t ctrl_coinc_cfg,
    input kgl_count_t     ctrl_casc_time_count,
    input logic           ctrl_casc_idle,
    input logic           ctrl_casc_restart,

    // Merged local singles
    input  logic        merge_casc_single_valid,
    input  kgl_single_t merge_casc_single,
    output logic        casc_merge_single_ready,
    input  kgl_time_t   merge_casc_progress,

    // Ring stream to kgl_coinc
    output logic                             casc_coinc_single_valid,
    output kgl_ring_single_t                 casc_coinc_single,
    input  logic                             coinc_casc_single_ready,
    output kgl_time_t                        casc_coinc_progress,
    output kgl_gap_t         [CASC_GAPS-1:0] casc_coinc_gap,

    // Board link
    output logic [63:0] m_casc_tdata,
    output logic        m_casc_tvalid,
    output logic        m_casc_tlast,
    input  logic        m_casc_tready,
    input  logic [63:0] s_casc_tdata,
    input  logic        s_casc_tvalid,
    input  logic        s_casc_tlast,
    output logic        s_casc_tready,

    output kgl_casc_events_t casc_ctrl_events,
    output kgl_casc_status_t casc_ctrl_status,
    output logic             casc_ctrl_idle
);

  // Global block and ring single
  logic             position;
  kgl_ring_single_t local_single;
  logic             local_ready;
  logic             release_valid;

  assign position = ctrl_casc_cfg.enable && ctrl_casc_cfg.position;

  always_comb begin
    local_single.time_stamp = merge_casc_single.time_stamp;
    local_single.block = RING_BLOCK_W'(merge_casc_single.block)
        + (position ? RING_BLOCK_W'(NUM_BLOCKS) : RING_BLOCK_W'(0));
    local_single.crystal = merge_casc_single.crystal;
    local_single.energy = merge_casc_single.energy;
    local_single.flags = merge_casc_single.flags;
  end

  // The ring single carries no crystal position
  logic [2*POSITION_W-1:0] position_unused;
  assign position_unused = {merge_casc_single.position_x, merge_casc_single.position_y};

  assign release_valid = merge_casc_single_valid && local_ready;
  assign casc_merge_single_ready = local_ready;

  // Progress to send, capped at the local horizon
  // The merge progress runs ahead of the horizon whenever every block shows a
  // head, and the peer's split check would take that for a time base ahead
  // of its own. The cap lags the count by a sample more than the merge's own
  // horizon, so no single released later can lie at or below it.
  localparam int unsigned SEND_HORIZON_OFFSET = MERGE_BOUND + 2;

  kgl_time_t send_horizon_q;
  kgl_time_t send_progress_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_horizon_q  <= '0;
      send_progress_q <= '0;
    end else begin
      send_horizon_q <= {
        ctrl_casc_time_count - kgl_count_t'(SEND_HORIZON_OFFSET), {FRACTION_W{1'b1}}
      };
      send_progress_q <= time_before(
          send_horizon_q, merge_casc_progress
      ) ? send_horizon_q : merge_casc_progress;
    end
  end

  // Send side
  logic send_event_tx_single;
  logic send_event_tx_drop;
  logic send_idle;

  kgl_cascade_send #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_send (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (ctrl_casc_cfg),
      .local_idle     (ctrl_casc_idle),
      .release_valid  (release_valid),
      .release_single (local_single),
      .progress       (send_progress_q),
      .m_casc_tdata   (m_casc_tdata),
      .m_casc_tvalid  (m_casc_tvalid),
      .m_casc_tlast   (m_casc_tlast),
      .m_casc_tready  (m_casc_tready),
      .event_tx_single(send_event_tx_single),
      .event_tx_drop  (send_event_tx_drop),
      .idle           (send_idle)
  );

  // Receive side
  logic                            receive_head_valid;
  kgl_ring_single_t                receive_head;
  logic                            ring_head_pop;
  logic                            receive_progress_valid;
  kgl_time_t                       receive_progress;
  kgl_time_t                       receive_stream_bound;
  logic                            receive_gap_valid;
  kgl_time_t                       receive_gap_first;
  kgl_time_t                       receive_gap_last;
  logic                            receive_event_rx_error;
  logic             [CASC_SEQ_W:0] receive_event_rx_lost;
  logic                            receive_split;
  logic                            receive_peer_idle;
  logic                            receive_idle;

  kgl_cascade_receive #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_receive (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (ctrl_casc_cfg),
      .now                  (ctrl_casc_time_count),
      .restart              (ctrl_casc_restart),
      .s_casc_tdata         (s_casc_tdata),
      .s_casc_tvalid        (s_casc_tvalid),
      .s_casc_tlast         (s_casc_tlast),
      .s_casc_tready        (s_casc_tready),
      .head_valid           (receive_head_valid),
      .head                 (receive_head),
      .head_pop             (ring_head_pop),
      .remote_progress_valid(receive_progress_valid),
      .remote_progress      (receive_progress),
      .stream_bound         (receive_stream_bound),
      .gap_valid            (receive_gap_valid),
      .gap_first            (receive_gap_first),
      .gap_last             (receive_gap_last),
      .event_rx_error       (receive_event_rx_error),
      .event_rx_lost        (receive_event_rx_lost),
      .split                (receive_split),
      .peer_idle            (receive_peer_idle),
      .idle                 (receive_idle)
  );

  // Ring merge
  logic ring_event_rx_single;
  logic ring_event_rx_late;
  logic ring_timeout;
  logic ring_idle;

  kgl_cascade_ring #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_ring (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (ctrl_casc_cfg),
      .coinc_cfg            (ctrl_coinc_cfg),
      .now                  (ctrl_casc_time_count),
      .restart              (ctrl_casc_restart),
      .local_valid          (merge_casc_single_valid),
      .local_single         (local_single),
      .local_ready          (local_ready),
      .local_progress       (merge_casc_progress),
      .head_valid           (receive_head_valid),
      .head                 (receive_head),
      .head_pop             (ring_head_pop),
      .remote_progress_valid(receive_progress_valid),
      .remote_progress      (receive_progress),
      .stream_bound         (receive_stream_bound),
      .gap_valid            (receive_gap_valid),
      .gap_first            (receive_gap_first),
      .gap_last             (receive_gap_last),
      .ring_valid           (casc_coinc_single_valid),
      .ring_single          (casc_coinc_single),
      .ring_ready           (coinc_casc_single_ready),
      .ring_progress        (casc_coinc_progress),
      .gaps                 (casc_coinc_gap),
      .event_rx_single      (ring_event_rx_single),
      .event_rx_late        (ring_event_rx_late),
      .timeout              (ring_timeout),
      .idle                 (ring_idle)
  );

  // Events, status and idle
  always_comb begin
    casc_ctrl_events.tx_single = send_event_tx_single;
    casc_ctrl_events.tx_drop   = send_event_tx_drop;
    casc_ctrl_events.rx_single = ring_event_rx_single;
    casc_ctrl_events.rx_late   = ring_event_rx_late;
    casc_ctrl_events.rx_error  = receive_event_rx_error;
    casc_ctrl_events.rx_lost   = receive_event_rx_lost;
    casc_ctrl_status.split     = receive_split;
    casc_ctrl_status.peer_idle = receive_peer_idle;
    casc_ctrl_status.timeout   = ring_timeout;
  end

  assign casc_ctrl_idle = send_idle && receive_idle && ring_idle;

endmodule
