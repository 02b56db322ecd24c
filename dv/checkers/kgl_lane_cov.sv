// Test plan cover points of the lane outputs
module kgl_lane_cov
  import kgl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input kgl_lane_cfg_t    ctrl_lane_cfg,
    input kgl_lane_events_t lane_ctrl_events,
    input logic             lane_build_hit_valid,
    input kgl_hit_t         lane_build_hit
);

  c_hit_stuck :
  cover property (@(posedge clk) disable iff (!rst_n)
      lane_build_hit_valid && lane_build_hit.flags.stuck);
  c_hit_overrange :
  cover property (@(posedge clk) disable iff (!rst_n)
      lane_build_hit_valid && lane_build_hit.flags.overrange);
  c_hit_pileup_flagged :
  cover property (@(posedge clk) disable iff (!rst_n)
      lane_build_hit_valid && lane_build_hit.flags.pileup && !ctrl_lane_cfg.pileup_reject);
  c_hit_double_mwd :
  cover property (@(posedge clk) disable iff (!rst_n)
      lane_build_hit_valid && ctrl_lane_cfg.double_mwd);
  c_tag_error :
  cover property (@(posedge clk) disable iff (!rst_n) lane_ctrl_events.tag_error);
  c_drain_loss :
  cover property (@(posedge clk) disable iff (!rst_n) lane_ctrl_events.drain_loss);
  c_no_time :
  cover property (@(posedge clk) disable iff (!rst_n) lane_ctrl_events.no_time);

endmodule
