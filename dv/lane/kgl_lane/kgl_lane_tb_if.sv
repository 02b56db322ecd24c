// Lane ports as the testbench drives and observes them
interface kgl_lane_tb_if
  import kgl_pkg::*;
(
    input logic clk
);

  logic rst_n;

  // ADC lane, sized for the widest build
  logic [MAX_SAMPLE_WIDTH-1:0] lane_sample;
  logic [1:0] lane_tag;
  logic lane_valid;

  // Controller side
  kgl_count_t ctrl_lane_time_count;
  logic ctrl_lane_time_step;
  logic ctrl_lane_run;
  logic ctrl_lane_snapshot_enable;
  kgl_lane_cfg_t ctrl_lane_cfg;
  logic ctrl_lane_commit;
  logic lane_ctrl_commit_ack;
  logic lane_ctrl_apply;
  logic ctrl_lane_walk_write;
  logic [4:0] ctrl_lane_walk_index;
  logic [WALK_W-1:0] ctrl_lane_walk_data;
  logic [WALK_W-1:0] lane_ctrl_walk_data;

  // Status and events
  kgl_block_state_e lane_ctrl_state;
  logic [CHANNELS-1:0] lane_ctrl_stuck;
  logic lane_ctrl_baseline_valid;
  logic lane_ctrl_idle;
  kgl_lane_events_t lane_ctrl_events;

  // Hits
  logic lane_build_hit_valid;
  kgl_hit_t lane_build_hit;

  // Snapshot read side, held quiet
  logic lane_egress_snap_valid;
  kgl_snap_desc_t lane_egress_snap_desc;
  logic egress_lane_snap_pop;
  logic egress_lane_snap_read;
  logic [SNAP_ADDR_W-1:0] egress_lane_snap_address;
  logic [63:0] lane_egress_snap_data;

endinterface
