// Test plan cover point of the frame mark queue
module kgl_ctrl_frame_cov (
    input logic clk,
    input logic rst_n,
    input logic time_frame_boundary,
    input logic next_valid_q
);

  c_frame_mark_merged :
  cover property (@(posedge clk) disable iff (!rst_n) time_frame_boundary && next_valid_q);

endmodule
