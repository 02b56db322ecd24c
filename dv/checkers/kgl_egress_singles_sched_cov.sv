// Test plan cover points of the singles-list block scheduler
module kgl_egress_singles_sched_cov
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS = 16,
    localparam int unsigned INDEX_W    = $clog2(NUM_BLOCKS)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [NUM_BLOCKS-1:0][WEIGHT_W-1:0] weight,
    input logic                                send,
    input logic [   INDEX_W-1:0]               block,
    input logic [  WEIGHT_W-1:0]               round_q,
    input logic [  WEIGHT_W-1:0]               block_round
);

  localparam logic [WEIGHT_W-1:0] WEIGHT_MAX = '1;
  localparam logic [WEIGHT_W-1:0] LATE_ROUND = WEIGHT_W'(200);

  c_singles_round_next :
  cover property (@(posedge clk) disable iff (!rst_n) send && block_round == round_q + 1'b1);
  c_singles_round_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      send && round_q != WEIGHT_W'(1) && block_round == WEIGHT_W'(1));
  c_singles_heaviest_late :
  cover property (@(posedge clk) disable iff (!rst_n)
      send && weight[block] == WEIGHT_MAX && block_round > LATE_ROUND);

endmodule
