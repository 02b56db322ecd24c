// Unit test of kgl_ram_1rw as flops and as tiled macros
module tb_kgl_ram_1rw;

  localparam int unsigned BENCHES = 8;
  localparam int unsigned CYCLE_LIMIT = 200_000;

  logic                      clk = 1'b0;
  logic        [BENCHES-1:0] done;
  int unsigned               cycles = 0;
  int unsigned               seed;

  always #2 clk = ~clk;

  // Flops
  tb_kgl_ram_1rw_bench #(
      .DEPTH(64),
      .WIDTH(8)
  ) u_flops_64x8 (
      .clk (clk),
      .done(done[0])
  );

  tb_kgl_ram_1rw_bench #(
      .DEPTH(256),
      .WIDTH(16)
  ) u_flops_256x16 (
      .clk (clk),
      .done(done[1])
  );

  // Macros: one tile of each kind
  tb_kgl_ram_1rw_bench #(
      .DEPTH       (256),
      .WIDTH       (128),
      .EXPECT_MACRO(0),
      .EXPECT_ROWS (1),
      .EXPECT_COLS (1)
  ) u_macro_256x128 (
      .clk (clk),
      .done(done[2])
  );

  tb_kgl_ram_1rw_bench #(
      .DEPTH       (256),
      .WIDTH       (32),
      .EXPECT_MACRO(1),
      .EXPECT_ROWS (1),
      .EXPECT_COLS (1)
  ) u_macro_256x32 (
      .clk (clk),
      .done(done[3])
  );

  tb_kgl_ram_1rw_bench #(
      .DEPTH       (256),
      .WIDTH       (50),
      .EXPECT_MACRO(2),
      .EXPECT_ROWS (1),
      .EXPECT_COLS (1)
  ) u_macro_256x50 (
      .clk (clk),
      .done(done[4])
  );

  tb_kgl_ram_1rw_bench #(
      .DEPTH       (512),
      .WIDTH       (9),
      .EXPECT_MACRO(3),
      .EXPECT_ROWS (1),
      .EXPECT_COLS (2)
  ) u_macro_512x9 (
      .clk (clk),
      .done(done[5])
  );

  // Macros: 256x128 in two rows, depth not a power of two
  tb_kgl_ram_1rw_bench #(
      .DEPTH       (300),
      .WIDTH       (100),
      .EXPECT_MACRO(0),
      .EXPECT_ROWS (2),
      .EXPECT_COLS (1)
  ) u_macro_300x100 (
      .clk (clk),
      .done(done[6])
  );

  // Macros: 256x32 in four rows
  tb_kgl_ram_1rw_bench #(
      .DEPTH       (1024),
      .WIDTH       (20),
      .EXPECT_MACRO(1),
      .EXPECT_ROWS (4),
      .EXPECT_COLS (1)
  ) u_macro_1024x20 (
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
    $display("PASS tb_kgl_ram_1rw");
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL tb_kgl_ram_1rw: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

endmodule
