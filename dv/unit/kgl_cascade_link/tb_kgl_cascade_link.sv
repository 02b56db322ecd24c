// Unit test of the cascade send and receive sides joined by a board link model
module tb_kgl_cascade_link;

  localparam int unsigned BENCHES = 2;
  localparam int unsigned CYCLE_LIMIT = 400_000;

  logic                      clk = 1'b0;
  logic        [BENCHES-1:0] done;
  int unsigned               cycles = 0;
  int unsigned               seed;

  always #2 clk = ~clk;

  tb_kgl_cascade_link_bench #(
      .NUM_BLOCKS(16)
  ) u_blocks16 (
      .clk (clk),
      .done(done[0])
  );

  tb_kgl_cascade_link_bench #(
      .NUM_BLOCKS(32)
  ) u_blocks32 (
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
    $display("PASS tb_kgl_cascade_link");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL tb_kgl_cascade_link: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

endmodule
