// Output scheduler and AXI4-Stream master
module kgl_egress
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    // Active scheduling configuration
    input logic [3:0][QUANTUM_W-1:0] ctrl_egress_quantum,
    input logic [6:0] ctrl_egress_high_water,
    input kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_egress_share_cfg,
    input logic [NUM_BLOCKS-1:0] ctrl_egress_singles_enable,

    // Coincidence records
    input logic coinc_egress_prompt_valid,
    input kgl_coinc_t coinc_egress_prompt,
    output logic egress_coinc_prompt_ready,
    input logic coinc_egress_delayed_valid,
    input kgl_coinc_t coinc_egress_delayed,
    output logic egress_coinc_delayed_ready,

    // Singles list, never stalled
    input logic merge_egress_single_valid,
    input kgl_single_t merge_egress_single,

    // Snapshot packet buffers
    input logic [NUM_BLOCKS-1:0] lane_egress_snap_valid,
    input kgl_snap_desc_t [NUM_BLOCKS-1:0] lane_egress_snap_desc,
    output logic [NUM_BLOCKS-1:0] egress_lane_snap_pop,
    output logic [NUM_BLOCKS-1:0] egress_lane_snap_read,
    output logic [SNAP_ADDR_W-1:0] egress_lane_snap_address,
    input logic [NUM_BLOCKS-1:0][63:0] lane_egress_snap_data,

    // Frame marks: kgl_ctrl holds the counter values of the boundary
    input logic ctrl_egress_frame_valid,
    input logic [31:0] ctrl_egress_frame_number,
    input kgl_count_t ctrl_egress_frame_time,
    output logic egress_ctrl_frame_taken,
    output logic egress_ctrl_frame_read,
    output logic [BLOCK_W:0] egress_ctrl_frame_word,
    input logic [63:0] ctrl_egress_frame_data,

    // Singles-list drops
    output logic egress_ctrl_singles_drop,
    output logic [BLOCK_W-1:0] egress_ctrl_singles_drop_block,

    // AXI4-Stream master
    output logic [63:0] m_axis_tdata,
    output logic m_axis_tvalid,
    output logic m_axis_tlast,
    input logic m_axis_tready
);
endmodule
