// Per-block lane
module kgl_lane
  import kgl_pkg::*;
#(
    parameter int unsigned SAMPLE_WIDTH = 14
) (
    input logic clk,
    input logic rst_n,

    // ADC lane
    input logic [SAMPLE_WIDTH-1:0] lane_sample,
    input logic [1:0] lane_tag,
    input logic lane_valid,

    // Time base and run state from kgl_ctrl
    input kgl_count_t ctrl_lane_time_count,
    input logic ctrl_lane_run,
    input logic ctrl_lane_snapshot_enable,

    // Active configuration and the commit handshake
    input kgl_lane_cfg_t ctrl_lane_cfg,
    input logic ctrl_lane_commit,
    output logic lane_ctrl_commit_ack,
    output logic lane_ctrl_apply,

    // Walk table port
    input logic ctrl_lane_walk_write,
    input logic [4:0] ctrl_lane_walk_index,
    input logic [WALK_W-1:0] ctrl_lane_walk_data,
    output logic [WALK_W-1:0] lane_ctrl_walk_data,

    // Status and counter strobes
    output kgl_block_state_e lane_ctrl_state,
    output logic [CHANNELS-1:0] lane_ctrl_stuck,
    output logic lane_ctrl_baseline_valid,
    output logic lane_ctrl_idle,
    output kgl_lane_events_t lane_ctrl_events,

    // Hits to the block builder, never stalled
    output logic lane_build_hit_valid,
    output kgl_hit_t lane_build_hit,

    // Snapshot packet buffer read side
    output logic lane_egress_snap_valid,
    output kgl_snap_desc_t lane_egress_snap_desc,
    input logic egress_lane_snap_pop,
    input logic egress_lane_snap_read,
    input logic [SNAP_ADDR_W-1:0] egress_lane_snap_address,
    output logic [63:0] lane_egress_snap_data
);
endmodule
