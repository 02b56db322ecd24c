// Assertions for kgl_cascade_receive
module kgl_cascade_receive_chk
  import kgl_pkg::*;
#(
    parameter  int unsigned DEPTH   = CASC_RECEIVE_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input logic                            clk,
    input logic                            rst_n,
    input kgl_casc_cfg_t                   cfg,
    input logic                            s_casc_tready,
    input logic                            head_valid,
    input kgl_ring_single_t                head,
    input logic                            head_pop,
    input logic                            remote_progress_valid,
    input kgl_time_t                       remote_progress,
    input logic                            gap_valid,
    input logic                            event_rx_error,
    input logic             [CASC_SEQ_W:0] event_rx_lost,
    input logic                            split,
    input logic                            peer_idle,
    input logic                            idle,
    input logic             [ COUNT_W-1:0] count,
    input logic             [ COUNT_W-1:0] reserved,
    input logic                            write,
    input logic                            pop
);

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Receive FIFO
  a_count_range :
  assert property (int'(count) <= int'(DEPTH));
  a_no_overflow :
  assert property (write |-> int'(count) < int'(DEPTH) || pop);
  a_room_reserved :
  assert property (cfg.enable && $past(cfg.enable) |-> int'(count) + int'(reserved) <= int'(DEPTH));
  a_head_flag :
  assert property (head_valid == (count != '0));
  a_head_stable :
  assert property (head_valid && !head_pop && cfg.enable |=> head_valid && $stable(head));
  a_no_write_disabled :
  assert property (!cfg.enable |-> !write);
  a_idle_empty :
  assert property (idle |-> !head_valid);

  // Events and status
  a_lost_range :
  assert property (int'(event_rx_lost) <= (1 << CASC_SEQ_W));
  a_ready_disabled :
  assert property ($past(rst_n) && !cfg.enable |=> s_casc_tready);
  a_split_disabled :
  assert property (!cfg.enable |=> !split && !peer_idle);

  // Reset
  a_reset_quiet :
  assert property (disable iff (1'b0) reset_seen && !rst_n |-> !s_casc_tready);

  // Known outputs
  a_known_control :
  assert property (!$isunknown(
      {
        s_casc_tready,
        head_valid,
        remote_progress_valid,
        gap_valid,
        event_rx_error,
        event_rx_lost,
        split,
        peer_idle,
        idle
      }
  ));
  a_known_head :
  assert property (head_valid |-> !$isunknown(head));
  a_known_progress :
  assert property (remote_progress_valid |-> !$isunknown(remote_progress));

endmodule
