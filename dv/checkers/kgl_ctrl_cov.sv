// Test plan cover points of the controller: sync and frame marks
module kgl_ctrl_cov
  import kgl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sync,
    input logic regs_run,
    input logic status_idle_q,
    input kgl_casc_cfg_t ctrl_casc_cfg,
    input kgl_casc_status_t casc_ctrl_status,
    input logic egress_ctrl_frame_taken
);

  logic peer_ready;

  assign peer_ready = !ctrl_casc_cfg.enable || casc_ctrl_status.peer_idle;

  c_sync_accepted :
  cover property (@(posedge clk) disable iff (!rst_n)
      sync && !regs_run && status_idle_q && peer_ready);
  c_sync_accepted_cascade :
  cover property (@(posedge clk) disable iff (!rst_n)
      sync && !regs_run && status_idle_q && ctrl_casc_cfg.enable && casc_ctrl_status.peer_idle);
  c_sync_ignored_peer_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      sync && !regs_run && status_idle_q && ctrl_casc_cfg.enable && !casc_ctrl_status.peer_idle);
  c_sync_ignored_in_run :
  cover property (@(posedge clk) disable iff (!rst_n) sync && regs_run);
  c_sync_ignored_not_idle :
  cover property (@(posedge clk) disable iff (!rst_n) sync && !regs_run && !status_idle_q);
  c_frame_mark_sent :
  cover property (@(posedge clk) disable iff (!rst_n) egress_ctrl_frame_taken);

endmodule
