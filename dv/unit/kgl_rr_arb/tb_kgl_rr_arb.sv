// Unit test of kgl_rr_arb at several requester counts
module tb_kgl_rr_arb;

  localparam int unsigned BENCHES = 4;
  localparam int unsigned CYCLE_LIMIT = 200_000;

  logic                      clk = 1'b0;
  logic        [BENCHES-1:0] done;
  int unsigned               cycles = 0;
  int unsigned               seed;

  always #2 clk = ~clk;

  tb_kgl_rr_arb_bench #(
      .N(2)
  ) u_n2 (
      .clk (clk),
      .done(done[0])
  );

  tb_kgl_rr_arb_bench #(
      .N(5)
  ) u_n5 (
      .clk (clk),
      .done(done[1])
  );

  tb_kgl_rr_arb_bench #(
      .N(16)
  ) u_n16 (
      .clk (clk),
      .done(done[2])
  );

  tb_kgl_rr_arb_bench #(
      .N(32)
  ) u_n32 (
      .clk (clk),
      .done(done[3])
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    // done starts from a random value until the benches clear it at time 0
    @(posedge clk);
    wait (&done);
    $display("PASS tb_kgl_rr_arb");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL tb_kgl_rr_arb: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

endmodule
