// One-read one-write RAM for equivalence proofs, with read data free in every cycle
module kgl_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // rd_data is left undriven here, and the proof script turns it into a free
  // value with setundef. The miter ties the gold and gate copies together.
  logic              clk_unused;
  logic              wr_en_unused;
  logic [ADDR_W-1:0] wr_addr_unused;
  logic [ WIDTH-1:0] wr_data_unused;
  logic              rd_en_unused;
  logic [ADDR_W-1:0] rd_addr_unused;

  assign clk_unused = clk;
  assign wr_en_unused = wr_en;
  assign wr_addr_unused = wr_addr;
  assign wr_data_unused = wr_data;
  assign rd_en_unused = rd_en;
  assign rd_addr_unused = rd_addr;

endmodule
