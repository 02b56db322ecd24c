// Test plan cover point of the snapshot block scheduler
module kgl_egress_snap_sched_cov #(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  queue_ready,
    input logic                  pick_found,
    input logic [NUM_BLOCKS-1:0] lane_valid_q,
    input logic [NUM_BLOCKS-1:0] in_flight_q,
    input logic [NUM_BLOCKS-1:0] holding
);

  // A round is due but a block in flight keeps it open
  c_snap_round_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      queue_ready && !pick_found && (lane_valid_q & ~in_flight_q) != '0 && holding != '0);

endmodule
