// Assertions for kgl_cascade_send
module kgl_cascade_send_chk
  import kgl_pkg::*;
#(
    parameter  int unsigned DEPTH   = CASC_SEND_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH) + 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input kgl_casc_cfg_t               cfg,
    input logic          [       63:0] m_casc_tdata,
    input logic                        m_casc_tvalid,
    input logic                        m_casc_tlast,
    input logic                        m_casc_tready,
    input logic                        event_tx_single,
    input logic                        event_tx_drop,
    input logic                        idle,
    input logic          [COUNT_W-1:0] count,
    input logic                        push,
    input logic                        pop,
    input logic                        fifo_full
);

  // Beat position within the packet on the link
  logic second_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_beat_q <= 1'b0;
    end else if (m_casc_tvalid && m_casc_tready) begin
      second_beat_q <= !m_casc_tlast;
    end
  end

  // Under a random initial state reset can start low with no falling edge
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshake
  a_tvalid_held :
  assert property (m_casc_tvalid && !m_casc_tready |=> m_casc_tvalid);
  a_beat_stable :
  assert property (m_casc_tvalid && !m_casc_tready |=> $stable(
      m_casc_tdata
  ) && $stable(
      m_casc_tlast
  ));
  a_two_beats :
  assert property (m_casc_tvalid |-> m_casc_tlast == second_beat_q);
  a_no_start_disabled :
  assert property (!cfg.enable && !m_casc_tvalid |=> !m_casc_tvalid);

  // Send FIFO
  a_count_range :
  assert property (int'(count) <= int'(DEPTH));
  a_no_overflow :
  assert property (push |-> !fifo_full);
  a_no_underflow :
  assert property (pop |-> count != '0);
  a_drop_when_full :
  assert property (event_tx_drop |-> $past(fifo_full) && event_tx_single);
  a_idle_empty :
  assert property (idle |-> count == '0);

  // Reset
  a_reset_quiet :
  assert property (disable iff (1'b0) reset_seen && !rst_n |-> !m_casc_tvalid);

  // Known outputs
  a_known_control :
  assert property (!$isunknown({m_casc_tvalid, event_tx_single, event_tx_drop, idle}));
  a_known_beat :
  assert property (m_casc_tvalid |-> !$isunknown({m_casc_tdata, m_casc_tlast}));

endmodule
