// Timestamp merge
module kgl_merge
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    input kgl_count_t ctrl_merge_horizon,

    // Block heads
    input logic [NUM_BLOCKS-1:0] admit_merge_head_valid,
    input kgl_single_t [NUM_BLOCKS-1:0] admit_merge_head,
    input logic [NUM_BLOCKS-1:0] admit_merge_pending,
    output logic merge_admit_pop_valid,
    output logic [BLOCK_W-1:0] merge_admit_pop_block,

    // Merged singles to kgl_coinc, which may stall
    output logic merge_coinc_single_valid,
    output kgl_single_t merge_coinc_single,
    input logic coinc_merge_single_ready,
    output kgl_time_t merge_coinc_progress,

    // Copy of every released single for the singles list
    output logic merge_egress_single_valid,
    output kgl_single_t merge_egress_single,

    output logic merge_ctrl_idle
);
endmodule
