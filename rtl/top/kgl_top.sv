// Kinglet-DAQ top level
module kgl_top
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS   = 16,
    parameter int unsigned SAMPLE_WIDTH = 14,
    parameter int unsigned MERGE_DEPTH  = 128
) (
    input logic clk,
    input logic rst_n,

    // ADC lanes
    input logic [NUM_BLOCKS*SAMPLE_WIDTH-1:0] lane_sample,
    input logic [2*NUM_BLOCKS-1:0] lane_tag,
    input logic [NUM_BLOCKS-1:0] lane_valid,

    // Scanner sync
    input logic sync,

    // APB4 slave
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // AXI4-Stream master
    output logic [63:0] m_axis_tdata,
    output logic m_axis_tvalid,
    output logic m_axis_tlast,
    input logic m_axis_tready
);
endmodule
