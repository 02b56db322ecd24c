// Prompt and delayed coincidence sorter
module kgl_coinc
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    input kgl_coinc_cfg_t ctrl_coinc_cfg,
    input logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] ctrl_coinc_pair_map,

    // Merged singles and merge progress
    input logic merge_coinc_single_valid,
    input kgl_single_t merge_coinc_single,
    output logic coinc_merge_single_ready,
    input kgl_time_t merge_coinc_progress,

    // Records to the egress queues
    output logic coinc_egress_prompt_valid,
    output kgl_coinc_t coinc_egress_prompt,
    input logic egress_coinc_prompt_ready,
    output logic coinc_egress_delayed_valid,
    output kgl_coinc_t coinc_egress_delayed,
    input logic egress_coinc_delayed_ready,

    output kgl_coinc_events_t coinc_ctrl_events,
    output logic coinc_ctrl_idle
);
endmodule
