// Test plan cover points of the controller: sync and frame marks
module kgl_ctrl_cov (
    input logic clk,
    input logic rst_n,
    input logic sync,
    input logic regs_run,
    input logic status_idle_q,
    input logic egress_ctrl_frame_taken
);

  c_sync_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) sync && !regs_run && status_idle_q);
  c_sync_ignored_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) sync && regs_run);
  c_sync_ignored_not_idle :
  cover property (@(posedge clk) disable iff (!rst_n) sync && !regs_run && !status_idle_q);
  c_frame_mark_sent :
  cover property (@(posedge clk) disable iff (!rst_n) egress_ctrl_frame_taken);

endmodule
