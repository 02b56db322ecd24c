// Single-port RAM for equivalence proofs, with read data free in every cycle
module kgl_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  // rd_data is left undriven here, and the proof script turns it into a free
  // value with setundef. The miter ties the gold and gate copies together.
  logic              clk_unused;
  logic              en_unused;
  logic              wr_en_unused;
  logic [ADDR_W-1:0] addr_unused;
  logic [ WIDTH-1:0] wr_data_unused;

  assign clk_unused = clk;
  assign en_unused = en;
  assign wr_en_unused = wr_en;
  assign addr_unused = addr;
  assign wr_data_unused = wr_data;

endmodule
