// Assertions for kgl_ram_1r1w, with a shadow copy of the written words
module kgl_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ WIDTH-1:0] rd_data
);

  // Only written words are compared, so nothing depends on the power-up
  // contents. A read and a write of one address in a cycle expect the old
  // word, so the read looks the shadow up before the write updates it.
  logic [WIDTH-1:0] shadow                [int unsigned];
  logic [WIDTH-1:0] expected;
  logic             expected_valid = 1'b0;

  always @(posedge clk) begin
    if (rd_en) begin
      expected_valid <= shadow.exists(int'(rd_addr));
      if (shadow.exists(int'(rd_addr))) begin
        expected <= shadow[int'(rd_addr)];
      end
    end
    if (wr_en) begin
      shadow[int'(wr_addr)] = wr_data;
    end
  end

  default clocking @(posedge clk);
  endclocking

  a_known_enables :
  assert property (!$isunknown({wr_en, rd_en}));
  a_wr_addr_known :
  assert property (wr_en |-> !$isunknown(wr_addr));
  a_wr_addr_range :
  assert property (wr_en |-> int'(wr_addr) < int'(DEPTH));
  a_rd_addr_known :
  assert property (rd_en |-> !$isunknown(rd_addr));
  a_rd_addr_range :
  assert property (rd_en |-> int'(rd_addr) < int'(DEPTH));
  a_rd_data_known :
  assert property (expected_valid |-> !$isunknown(rd_data));
  a_rd_data :
  assert property (expected_valid |-> rd_data == expected);

endmodule
