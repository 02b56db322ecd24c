// Unit test of kgl_merge at the default block count and at a count that pads the tree
module tb_kgl_merge;

  localparam int unsigned BENCHES = 2;
  localparam int unsigned CYCLE_LIMIT = 400_000;

  logic                      clk = 1'b0;
  logic        [BENCHES-1:0] done;
  int unsigned               cycles = 0;
  int unsigned               seed;

  always #2 clk = ~clk;

  tb_kgl_merge_bench #(
      .NUM_BLOCKS(16)
  ) u_blocks16 (
      .clk (clk),
      .done(done[0])
  );

  tb_kgl_merge_bench #(
      .NUM_BLOCKS(5)
  ) u_blocks5 (
      .clk (clk),
      .done(done[1])
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    // done starts from a random value until the benches clear it at time 0
    @(posedge clk);
    wait (&done);
    $display("PASS tb_kgl_merge");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL tb_kgl_merge: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

endmodule
