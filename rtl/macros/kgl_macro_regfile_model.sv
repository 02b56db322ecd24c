// Simulation model of an ASAP7 fakeregfile macro (1R1W, bit write mask)
module kgl_macro_regfile_model #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = 7
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the address being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
