// Reset in the first cycle of a proof only
module kgl_formal_reset (
    input  logic clk,
    output logic rst_n,
    output logic running
);

  logic started_q = 1'b0;
  logic running_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    running_q <= started_q;
  end

  assign rst_n   = started_q;
  assign running = running_q;

endmodule
