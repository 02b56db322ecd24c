// Unit test of kgl_egress_singles_sched at 4, 5, 16 and 32 blocks
module tb_kgl_egress_singles_sched;

  localparam int unsigned BENCHES = 4;
  localparam int unsigned CYCLE_LIMIT = 1_500_000;

  logic                      clk = 1'b0;
  logic        [BENCHES-1:0] done;
  int unsigned               errors     [BENCHES];
  int unsigned               cycles = 0;
  int unsigned               seed;

  always #2 clk = ~clk;

  tb_kgl_egress_singles_sched_bench #(
      .NUM_BLOCKS(4)
  ) u_blocks4 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_kgl_egress_singles_sched_bench #(
      .NUM_BLOCKS(5)
  ) u_blocks5 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_kgl_egress_singles_sched_bench #(
      .NUM_BLOCKS(16)
  ) u_blocks16 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_kgl_egress_singles_sched_bench #(
      .NUM_BLOCKS(32)
  ) u_blocks32 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    // done starts from a random value until the benches clear it at time 0
    @(posedge clk);
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $display("FAIL tb_kgl_egress_singles_sched: %0d errors", total);
      $fatal(1);
    end
    $display("PASS tb_kgl_egress_singles_sched");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL tb_kgl_egress_singles_sched: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

endmodule
