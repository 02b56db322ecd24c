// Test plan cover points of the block state machine
module kgl_hitdet_cov
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input kgl_lane_cfg_t                ctrl_lane_cfg,
    input kgl_block_state_e             state_now,
    input logic                         open_hit,
    input logic                         pileup_arrival,
    input logic                         drain_arrival,
    input logic          [LENGTH_W-1:0] heff_q,
    input logic          [LENGTH_W-1:0] busy_left_q
);

  // Instants since the hit opened, valid while busy
  logic [LENGTH_W-1:0] since_open;

  assign since_open = heff_q - busy_left_q;

  c_holdoff_longest :
  cover property (@(posedge clk) disable iff (!rst_n)
      open_hit && heff_q == LENGTH_W'(HOLDOFF_MAX));
  c_pileup_in_cft_delay :
  cover property (@(posedge clk) disable iff (!rst_n)
      pileup_arrival && state_now == BLOCK_BUSY &&
      since_open < LENGTH_W'(ctrl_lane_cfg.cft_delay));
  c_pileup_double_mwd :
  cover property (@(posedge clk) disable iff (!rst_n)
      pileup_arrival && ctrl_lane_cfg.double_mwd);
  c_drain_arrival :
  cover property (@(posedge clk) disable iff (!rst_n) drain_arrival);

endmodule
