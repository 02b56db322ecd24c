// Assertions for kgl_ram_1rw, with a shadow copy of the written words
module kgl_ram_1rw_chk #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic              wr_en,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic [ WIDTH-1:0] rd_data
);

  // Read data is compared after a read of a written word and until the next
  // access. A write leaves rd_data undefined.
  logic [WIDTH-1:0] shadow                [int unsigned];
  logic [WIDTH-1:0] expected;
  logic             expected_valid = 1'b0;

  always @(posedge clk) begin
    if (en && wr_en) begin
      shadow[int'(addr)] = wr_data;
      expected_valid <= 1'b0;
    end else if (en) begin
      expected_valid <= shadow.exists(int'(addr));
      if (shadow.exists(int'(addr))) begin
        expected <= shadow[int'(addr)];
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  a_known_enable :
  assert property (!$isunknown(en));
  a_known_write :
  assert property (en |-> !$isunknown(wr_en));
  a_addr_known :
  assert property (en |-> !$isunknown(addr));
  a_addr_range :
  assert property (en |-> int'(addr) < int'(DEPTH));
  a_rd_data_known :
  assert property (expected_valid |-> !$isunknown(rd_data));
  a_rd_data :
  assert property (expected_valid |-> rd_data == expected);

endmodule
