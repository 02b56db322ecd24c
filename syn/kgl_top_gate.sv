// kgl_top around its synthesized netlist, for the gate-level tests
module kgl_top #(
    parameter int unsigned NUM_BLOCKS   = `KGL_GATE_NUM_BLOCKS,
    parameter int unsigned SAMPLE_WIDTH = `KGL_GATE_SAMPLE_WIDTH,
    parameter int unsigned MERGE_DEPTH  = `KGL_GATE_MERGE_DEPTH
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
    input logic m_axis_tready,

    // Cascade link to the other chip
    output logic [63:0] m_casc_tdata,
    output logic m_casc_tvalid,
    output logic m_casc_tlast,
    input logic m_casc_tready,
    input logic [63:0] s_casc_tdata,
    input logic s_casc_tvalid,
    input logic s_casc_tlast,
    output logic s_casc_tready
);

  // The netlist has no parameters, so a bench of another build must stop here
  if (NUM_BLOCKS != `KGL_GATE_NUM_BLOCKS || SAMPLE_WIDTH != `KGL_GATE_SAMPLE_WIDTH ||
      MERGE_DEPTH != `KGL_GATE_MERGE_DEPTH) begin : g_wrong_build
    $error("the netlist has %0d blocks, %0d-bit samples and merge depth %0d",
           `KGL_GATE_NUM_BLOCKS, `KGL_GATE_SAMPLE_WIDTH, `KGL_GATE_MERGE_DEPTH);
  end

  kgl_top_netlist u_netlist (.*);

endmodule
