// Unit test of kgl_coinc
module tb_kgl_coinc;

  localparam int unsigned CYCLE_LIMIT = 3_000_000;

  logic        clk = 1'b0;
  logic        done16;
  logic        done5;
  int unsigned cycles = 0;
  int unsigned seed;

  always #2 clk = ~clk;

  tb_kgl_coinc_bench #(
      .NUM_BLOCKS(16)
  ) u_blocks16 (
      .clk (clk),
      .done(done16)
  );

  // Five blocks put the ring boundary off a power of two
  tb_kgl_coinc_bench #(
      .NUM_BLOCKS(5)
  ) u_blocks5 (
      .clk (clk),
      .done(done5)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    // done starts from a random value until the bench clears it at time 0
    @(posedge clk);
    wait (done16 && done5);
    $display("PASS tb_kgl_coinc");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL tb_kgl_coinc: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

endmodule
