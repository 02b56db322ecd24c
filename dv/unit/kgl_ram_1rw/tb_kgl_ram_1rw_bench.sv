// One kgl_ram_1rw with its stimulus and reference array
module tb_kgl_ram_1rw_bench #(
    parameter int unsigned DEPTH        = 64,
    parameter int unsigned WIDTH        = 8,
    // Expected macro tiling, EXPECT_MACRO -1 for flops
    parameter int          EXPECT_MACRO = -1,
    parameter int unsigned EXPECT_ROWS  = 0,
    parameter int unsigned EXPECT_COLS  = 0
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned WORDS = (WIDTH + 31) / 32;
  localparam int unsigned HOT_ADDRESSES = 4;

  logic              en;
  logic              wr_en;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;

  kgl_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .en     (en),
      .wr_en  (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  // Implementation check
  if (EXPECT_MACRO >= 0) begin : g_expect_macro
    initial begin
      if (u_dut.g_macro.MACRO != EXPECT_MACRO || u_dut.g_macro.ROWS != EXPECT_ROWS ||
          u_dut.g_macro.COLS != EXPECT_COLS) begin
        fail($sformatf(
             "macro %0d in %0d x %0d tiles",
             u_dut.g_macro.MACRO,
             u_dut.g_macro.ROWS,
             u_dut.g_macro.COLS
             ));
      end
    end
  end else begin : g_expect_flops
    initial begin
      if (DEPTH * WIDTH > 4096) begin
        fail("flop array above 4096 bits");
      end
    end
  end

  typedef enum int {
    MODE_RANDOM,
    MODE_FILL,
    MODE_READ_ALL
  } mode_e;

  mode_e                    mode = MODE_RANDOM;
  int unsigned              access_rate = 50;
  int unsigned              write_rate = 50;
  int unsigned              sweep = 0;

  logic        [ WIDTH-1:0] model                     [        DEPTH];
  bit                       written                   [        DEPTH];
  logic        [ WIDTH-1:0] expected;
  bit                       expected_valid = 1'b0;
  logic        [ADDR_W-1:0] hot                       [HOT_ADDRESSES];

  // Coverage of the interesting cases
  int unsigned              seen_hold = 0;
  int unsigned              seen_read_after_write = 0;
  int unsigned              seen_row_change = 0;
  bit                       previous_write = 1'b0;
  logic        [ADDR_W-1:0] last_rd_addr;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] word;
    for (int i = 0; i < int'(WORDS); i++) begin
      word[i*32+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    if ($urandom_range(99) < 40) begin
      return hot[$urandom_range(HOT_ADDRESSES-1)];
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  function automatic void fail(input string what);
    $display("FAIL tb_kgl_ram_1rw: DEPTH=%0d WIDTH=%0d: %s at %0t", DEPTH, WIDTH, what, $time);
    $fatal(1);
  endfunction

  // Driver
  always @(posedge clk) begin
    case (mode)
      MODE_FILL: begin
        en      <= 1'b1;
        wr_en   <= 1'b1;
        addr    <= ADDR_W'(sweep % DEPTH);
        wr_data <= random_word();
        sweep   <= sweep + 1;
      end
      MODE_READ_ALL: begin
        en    <= 1'($urandom_range(1));
        wr_en <= 1'b0;
        addr  <= ADDR_W'(sweep % DEPTH);
        if (en) begin
          sweep <= sweep + 1;
        end
      end
      default: begin
        en      <= $urandom_range(99) < access_rate;
        wr_en   <= $urandom_range(99) < write_rate;
        addr    <= random_address();
        wr_data <= random_word();
      end
    endcase
  end

  // Reference array. Read data is checked from the cycle after a read
  // until the next access, and is left unchecked after a write.
  always @(posedge clk) begin
    if (expected_valid && rd_data != expected) begin
      fail($sformatf("rd_data %h, expected %h", rd_data, expected));
    end
    if (expected_valid && !en) begin
      seen_hold++;
    end

    if (en && wr_en) begin
      model[addr]    <= wr_data;
      written[addr]  <= 1'b1;
      expected_valid <= 1'b0;
    end else if (en) begin
      expected_valid <= written[addr];
      expected <= model[addr];
      if (previous_write && written[addr]) begin
        seen_read_after_write++;
      end
      if (DEPTH > 256 && addr[ADDR_W-1] != last_rd_addr[ADDR_W-1]) begin
        seen_row_change++;
      end
      last_rd_addr <= addr;
    end
    if (en) begin
      previous_write <= wr_en;
    end
  end

  task automatic run(input int unsigned cycles, input mode_e run_mode,
                     input int unsigned access_percent, input int unsigned write_percent);
    mode = run_mode;
    access_rate = access_percent;
    write_rate = write_percent;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    done = 1'b0;
    en = 1'b0;
    wr_en = 1'b0;
    for (int i = 0; i < int'(DEPTH); i++) begin
      written[i] = 1'b0;
    end
    for (int i = 0; i < int'(HOT_ADDRESSES); i++) begin
      hot[i] = ADDR_W'($urandom_range(DEPTH - 1));
    end
    hot[0] = '0;
    hot[1] = ADDR_W'(DEPTH - 1);
    repeat (2) @(posedge clk);

    // Directed: write and read back every word
    sweep = 0;
    run(DEPTH, MODE_FILL, 0, 0);
    sweep = 0;
    while (sweep < DEPTH) begin
      run(1, MODE_READ_ALL, 0, 0);
    end

    // Random traffic
    for (int phase = 0; phase < 40; phase++) begin
      run($urandom_range(400, 20), MODE_RANDOM, $urandom_range(100), $urandom_range(100));
    end
    run(2, MODE_RANDOM, 0, 0);

    if (seen_hold == 0 || seen_read_after_write == 0 || (DEPTH > 256 && seen_row_change == 0)) begin
      fail($sformatf(
           "missed a case: hold %0d read after write %0d row change %0d",
           seen_hold,
           seen_read_after_write,
           seen_row_change
           ));
    end
    done = 1'b1;
  end

endmodule
