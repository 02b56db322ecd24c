// Test plan cover points of the snapshot engine
module kgl_snapshot_cov
  import kgl_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input kgl_lane_cfg_t         ctrl_lane_cfg,
    input logic                  hit_offered,
    input logic                  prescale_take,
    input logic                  copy_start,
    input logic                  resolve,
    input logic                  window_broken,
    input logic                  room,
    input logic                  queue_ready,
    input logic [SNAP_LEN_W-1:0] cfg_pre_q,
    input logic [SNAP_LEN_W-1:0] cfg_post_q
);

  localparam int unsigned SNAP_WORDS_MAX = 32;

  // The controller clamps PRE + POST before the lane sees it, so a clamped
  // request shows here as a snapshot of the longest length
  logic [SNAP_LEN_W:0] length;

  assign length = {1'b0, cfg_pre_q} + {1'b0, cfg_post_q};

  c_snapshot_pre_zero :
  cover property (@(posedge clk) disable iff (!rst_n) copy_start && cfg_pre_q == '0);
  c_snapshot_post_beyond_holdoff :
  cover property (@(posedge clk) disable iff (!rst_n)
      copy_start && HOLDOFF_W'(cfg_post_q) > ctrl_lane_cfg.holdoff);
  c_snapshot_longest :
  cover property (@(posedge clk) disable iff (!rst_n)
      copy_start && length == (SNAP_LEN_W + 1)'(SNAP_WORDS_MAX));
  c_snapshot_prescaled_out :
  cover property (@(posedge clk) disable iff (!rst_n) hit_offered && !prescale_take);
  c_snapshot_no_room :
  cover property (@(posedge clk) disable iff (!rst_n) resolve && !window_broken && !room);
  c_snapshot_queue_limit :
  cover property (@(posedge clk) disable iff (!rst_n) resolve && !window_broken && !queue_ready);

endmodule
