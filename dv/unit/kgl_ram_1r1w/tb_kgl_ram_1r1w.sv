// Unit test of kgl_ram_1r1w as flops and as tiled macros
module tb_kgl_ram_1r1w;

  localparam int unsigned BENCHES = 8;
  localparam int unsigned CYCLE_LIMIT = 200_000;

  logic                      clk = 1'b0;
  logic        [BENCHES-1:0] done;
  int unsigned               cycles = 0;
  int unsigned               seed;

  always #2 clk = ~clk;

  // Flops
  tb_kgl_ram_1r1w_bench #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_flops_16x8 (
      .clk (clk),
      .done(done[0])
  );

  tb_kgl_ram_1r1w_bench #(
      .DEPTH(100),
      .WIDTH(40)
  ) u_flops_100x40 (
      .clk (clk),
      .done(done[1])
  );

  tb_kgl_ram_1r1w_bench #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_flops_64x64 (
      .clk (clk),
      .done(done[2])
  );

  // Macros: two 128x64 across width
  tb_kgl_ram_1r1w_bench #(
      .DEPTH       (128),
      .WIDTH       (72),
      .EXPECT_MACRO(0),
      .EXPECT_ROWS (1),
      .EXPECT_COLS (2)
  ) u_macro_128x72 (
      .clk (clk),
      .done(done[3])
  );

  // Macros: 128x64 in two rows and two columns, depth not a power of two
  tb_kgl_ram_1r1w_bench #(
      .DEPTH       (200),
      .WIDTH       (100),
      .EXPECT_MACRO(0),
      .EXPECT_ROWS (2),
      .EXPECT_COLS (2)
  ) u_macro_200x100 (
      .clk (clk),
      .done(done[4])
  );

  // Macros: 128x64 in four rows
  tb_kgl_ram_1r1w_bench #(
      .DEPTH       (512),
      .WIDTH       (40),
      .EXPECT_MACRO(0),
      .EXPECT_ROWS (4),
      .EXPECT_COLS (1)
  ) u_macro_512x40 (
      .clk (clk),
      .done(done[5])
  );

  // Macros: 64x64 fits better
  tb_kgl_ram_1r1w_bench #(
      .DEPTH       (64),
      .WIDTH       (100),
      .EXPECT_MACRO(1),
      .EXPECT_ROWS (1),
      .EXPECT_COLS (2)
  ) u_macro_64x100 (
      .clk (clk),
      .done(done[6])
  );

  // Macros: 32x46 fits better
  tb_kgl_ram_1r1w_bench #(
      .DEPTH       (32),
      .WIDTH       (138),
      .EXPECT_MACRO(2),
      .EXPECT_ROWS (1),
      .EXPECT_COLS (3)
  ) u_macro_32x138 (
      .clk (clk),
      .done(done[7])
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    // done starts from a random value until the benches clear it at time 0
    @(posedge clk);
    wait (&done);
    $display("PASS tb_kgl_ram_1r1w");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL tb_kgl_ram_1r1w: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

endmodule
