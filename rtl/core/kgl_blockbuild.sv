// Block builder
module kgl_blockbuild
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    // Hits from the lanes
    input logic [NUM_BLOCKS-1:0] lane_build_hit_valid,
    input kgl_hit_t [NUM_BLOCKS-1:0] lane_build_hit,

    // Configuration
    input logic [NUM_BLOCKS-1:0] ctrl_build_bypass,
    input logic [NUM_BLOCKS-1:0][COARSE_OFFSET_W-1:0] ctrl_build_coarse_offset,
    input logic [ENERGY_SHIFT_W-1:0] ctrl_build_energy_shift,

    // Position and calibration table port
    input logic ctrl_build_table_valid,
    input kgl_table_req_t ctrl_build_table_req,
    output logic build_ctrl_table_done,
    output logic [31:0] build_ctrl_table_data,

    // Singles to admission, one per cycle, never stalled
    output logic build_admit_single_valid,
    output kgl_single_t build_admit_single,

    // Drops and status
    output kgl_single_event_t build_ctrl_event,
    output logic [NUM_BLOCKS-1:0] build_ctrl_block_empty,
    output logic build_ctrl_idle
);
endmodule
