// Reset of the kgl_merge netlist from an unknown state
`timescale 1ns / 1ps

module kgl_merge_reset_tb #(
    parameter int NUM_BLOCKS = 4
);

  localparam int BLOCK_W = 5;
  localparam int COUNT_W = 48;
  localparam int TIME_W = 54;
  localparam int SINGLE_W = 99;
  localparam int RESET_CYCLES = 4;
  localparam int RUN_CYCLES = 32;
  localparam int CONTROL_W = 1 + BLOCK_W + 1 + TIME_W + 1 + 1;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  logic [COUNT_W-1:0] ctrl_merge_horizon = '0;
  logic [NUM_BLOCKS-1:0] admit_merge_head_valid = '0;
  logic [NUM_BLOCKS*SINGLE_W-1:0] admit_merge_head = '0;
  logic [NUM_BLOCKS-1:0] admit_merge_pending = '0;
  logic coinc_merge_single_ready = 1'b1;

  wire merge_admit_pop_valid;
  wire [BLOCK_W-1:0] merge_admit_pop_block;
  wire merge_coinc_single_valid;
  wire [SINGLE_W-1:0] merge_coinc_single;
  wire [TIME_W-1:0] merge_coinc_progress;
  wire merge_egress_single_valid;
  wire [SINGLE_W-1:0] merge_egress_single;
  wire merge_ctrl_idle;

  kgl_merge u_merge (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_merge_horizon       (ctrl_merge_horizon),
      .admit_merge_head_valid   (admit_merge_head_valid),
      .admit_merge_head         (admit_merge_head),
      .admit_merge_pending      (admit_merge_pending),
      .merge_admit_pop_valid    (merge_admit_pop_valid),
      .merge_admit_pop_block    (merge_admit_pop_block),
      .merge_coinc_single_valid (merge_coinc_single_valid),
      .merge_coinc_single       (merge_coinc_single),
      .coinc_merge_single_ready (coinc_merge_single_ready),
      .merge_coinc_progress     (merge_coinc_progress),
      .merge_egress_single_valid(merge_egress_single_valid),
      .merge_egress_single      (merge_egress_single),
      .merge_ctrl_idle          (merge_ctrl_idle)
  );

  // The single payloads are left out, because their flops are not reset and
  // only count while the matching valid is set.
  wire [CONTROL_W-1:0] control = {
    merge_admit_pop_valid,
    merge_admit_pop_block,
    merge_coinc_single_valid,
    merge_coinc_progress,
    merge_egress_single_valid,
    merge_ctrl_idle
  };

  always #1.111 clk = ~clk;

  int errors = 0;

  task automatic check(input string phase, input int cycle);
    if ($isunknown(control)) begin
      errors++;
      $display(
          "FAIL %s cycle %0d: pop_valid %b pop_block %b coinc_valid %b progress %h egress_valid %b idle %b",
          phase, cycle, merge_admit_pop_valid, merge_admit_pop_block, merge_coinc_single_valid,
          merge_coinc_progress, merge_egress_single_valid, merge_ctrl_idle);
    end
  endtask

  initial begin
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
      $display("PASS kgl_merge netlist leaves reset with every control output known");
    end else begin
      $display("FAIL %0d checks", errors);
    end
    $finish;
  end

endmodule
