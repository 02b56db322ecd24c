// Unit test of the cascade registers of kgl_ctrl at the smallest, default and largest block count
module tb_kgl_ctrl_casc;

  localparam int unsigned BENCHES = 3;
  localparam int unsigned CYCLE_LIMIT = 400_000;

  logic                      clk = 1'b0;
  logic        [BENCHES-1:0] done;
  int unsigned               cycles = 0;
  int unsigned               seed;

  always #2 clk = ~clk;

  tb_kgl_ctrl_casc_bench #(
      .NUM_BLOCKS  (4),
      .SAMPLE_WIDTH(12),
      .MERGE_DEPTH (64)
  ) u_blocks4 (
      .clk (clk),
      .done(done[0])
  );

  tb_kgl_ctrl_casc_bench #(
      .NUM_BLOCKS  (16),
      .SAMPLE_WIDTH(14),
      .MERGE_DEPTH (128)
  ) u_blocks16 (
      .clk (clk),
      .done(done[1])
  );

  tb_kgl_ctrl_casc_bench #(
      .NUM_BLOCKS  (32),
      .SAMPLE_WIDTH(16),
      .MERGE_DEPTH (512)
  ) u_blocks32 (
      .clk (clk),
      .done(done[2])
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    // done starts from a random value until the benches clear it at time 0
    @(posedge clk);
    wait (&done);
    $display("PASS tb_kgl_ctrl_casc");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL tb_kgl_ctrl_casc: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

endmodule
