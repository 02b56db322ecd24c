// Simulation model of an ASAP7 fakeram macro (single port, no write mask)
module kgl_macro_sram_model #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // The output after a write is not specified for the macro, so we drive X
  // to catch any user that relies on it.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= we_in ? 'x : mem_q[addr_in];
    end
  end

endmodule
