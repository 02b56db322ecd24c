// Counters of one block-indexed event source with a shared incrementer.
// A source reports at most one event per cycle, so one adder serves every
// counter behind it. The event is registered, the counter is read in the next
// cycle and written back incremented in the cycle after that.
module kgl_ctrl_event_bank
  import kgl_pkg::*;
#(
    parameter  int unsigned BLOCKS = 16,
    parameter  int unsigned KINDS  = 4,
    localparam int unsigned KIND_W = (KINDS > 1) ? $clog2(KINDS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic source_bank_valid,
    input logic [BLOCK_W-1:0] source_bank_block,
    input logic [KIND_W-1:0] source_bank_kind,

    output logic [BLOCKS-1:0][KINDS-1:0][31:0] bank_counters
);

  logic [BLOCKS-1:0][KINDS-1:0][31:0] counter_q;

  logic valid_s1_q;
  logic [BLOCK_W-1:0] block_s1_q;
  logic [KIND_W-1:0] kind_s1_q;
  logic [31:0] read_s1;
  logic forward_s1;

  logic valid_s2_q;
  logic [BLOCK_W-1:0] block_s2_q;
  logic [KIND_W-1:0] kind_s2_q;
  logic [31:0] value_s2_q;
  logic [31:0] sum_s2;

  // Event capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      block_s1_q <= '0;
      kind_s1_q  <= '0;
    end else begin
      valid_s1_q <= source_bank_valid && (32'(source_bank_block) < BLOCKS) &&
          (32'(source_bank_kind) < KINDS);
      if (source_bank_valid) begin
        block_s1_q <= source_bank_block;
        kind_s1_q  <= source_bank_kind;
      end
    end
  end

  // Counter read
  always_comb begin
    read_s1 = '0;
    for (int block = 0; block < int'(BLOCKS); block++) begin
      for (int kind = 0; kind < int'(KINDS); kind++) begin
        if (32'(block_s1_q) == block && 32'(kind_s1_q) == kind) begin
          read_s1 = counter_q[block][kind];
        end
      end
    end
  end

  // The counter written back in this cycle has not reached its register yet
  assign forward_s1 = valid_s2_q && block_s2_q == block_s1_q && kind_s2_q == kind_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      block_s2_q <= '0;
      kind_s2_q  <= '0;
      value_s2_q <= '0;
    end else begin
      valid_s2_q <= valid_s1_q;
      if (valid_s1_q) begin
        block_s2_q <= block_s1_q;
        kind_s2_q  <= kind_s1_q;
        value_s2_q <= forward_s1 ? sum_s2 : read_s1;
      end
    end
  end

  // Increment and write back
  assign sum_s2 = value_s2_q + 32'd1;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind
      logic write_s2;

      assign write_s2 = valid_s2_q && 32'(block_s2_q) == block && 32'(kind_s2_q) == kind;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          counter_q[block][kind] <= '0;
        end else if (write_s2) begin
          counter_q[block][kind] <= sum_s2;
        end
      end
    end
  end

  assign bank_counters = counter_q;

endmodule
