// Admission and shared singles buffer
module kgl_admit
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS  = 16,
    parameter int unsigned MERGE_DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    // Time base and horizon
    input kgl_count_t ctrl_admit_horizon,

    // Per-block sharing configuration and clears at apply
    input kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_admit_share_cfg,
    input logic [NUM_BLOCKS-1:0] ctrl_admit_block_clear,

    // Singles from the block builder
    input logic build_admit_single_valid,
    input kgl_single_t build_admit_single,

    // Block heads for the merge; a pop shows the next head in the following cycle
    output logic [NUM_BLOCKS-1:0] admit_merge_head_valid,
    output kgl_single_t [NUM_BLOCKS-1:0] admit_merge_head,
    output logic [NUM_BLOCKS-1:0] admit_merge_pending,
    input logic merge_admit_pop_valid,
    input logic [BLOCK_W-1:0] merge_admit_pop_block,

    // Events and status
    output kgl_single_event_t admit_ctrl_event,
    output logic admit_ctrl_idle
);
endmodule
