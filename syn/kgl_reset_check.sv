// Reset of a netlist from an unknown state, with its control outputs checked
`timescale 1ns / 1ps

module kgl_reset_check #(
    parameter string NAME = "netlist",
    parameter int WIDTH = 1,
    parameter int RESET_CYCLES = 4,
    parameter int RUN_CYCLES = 32
) (
    output logic clk,
    output logic rst_n,
    input logic [WIDTH-1:0] control
);

  // The bench prints the names of unknown outputs while this is set
  logic checking = 1'b0;
  int errors = 0;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  task automatic check(input string phase, input int cycle);
    checking = 1'b1;
    if ($isunknown(control)) begin
      errors++;
      $display("FAIL %s %s cycle %0d", NAME, phase, cycle);
    end
    #0.1 checking = 1'b0;
  endtask

  // Every flop starts at X, and rst_n too until it is asserted
  initial begin
    rst_n = 1'bx;
    #0.5 rst_n = 1'b0;

    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check("reset", cycle);
    end

    rst_n = 1'b1;

    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check("run", cycle);
    end

    if (errors == 0) begin
      $display("PASS %s leaves reset with every control output known", NAME);
    end else begin
      $display("FAIL %s: %0d of %0d checks", NAME, errors, RESET_CYCLES + RUN_CYCLES);
    end
    $finish;
  end

endmodule
