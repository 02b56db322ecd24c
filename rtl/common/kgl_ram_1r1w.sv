// One-read one-write RAM with registered read data.
// Up to 4,096 bits the array is built from flops. Larger arrays tile the
// ASAP7 register-file macros across width and depth, using the macro that
// needs the fewest tiles and then the fewest bits. In both forms a read
// returns the word from before a write to the same address in that cycle, and
// rd_data holds until the next read. The contents are never reset.
module kgl_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned MACRO_COUNT = 3;

  // Macro choices, in order of preference on a tie
  localparam int unsigned MACRO_DEPTHS[MACRO_COUNT] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTHS[MACRO_COUNT] = '{64, 64, 46};

  function automatic int unsigned tiles(input int unsigned macro_depth,
                                        input int unsigned macro_width);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best;
    int unsigned best_tiles;
    int unsigned best_bits;
    best = 0;
    best_tiles = tiles(MACRO_DEPTHS[0], MACRO_WIDTHS[0]);
    best_bits = best_tiles * MACRO_DEPTHS[0] * MACRO_WIDTHS[0];
    for (int kind = 1; kind < int'(MACRO_COUNT); kind++) begin
      int unsigned kind_tiles;
      int unsigned kind_bits;
      kind_tiles = tiles(MACRO_DEPTHS[kind], MACRO_WIDTHS[kind]);
      kind_bits  = kind_tiles * MACRO_DEPTHS[kind] * MACRO_WIDTHS[kind];
      if (kind_tiles < best_tiles || (kind_tiles == best_tiles && kind_bits < best_bits)) begin
        best       = kind;
        best_tiles = kind_tiles;
        best_bits  = kind_bits;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_LIMIT;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;

  end else begin : g_macro

    localparam int unsigned MACRO = best_macro();
    localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_W = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [       ROW_W-1:0] wr_row;
    logic [       ROW_W-1:0] rd_row;
    logic [       ROW_W-1:0] rd_row_q;
    logic [      FULL_W-1:0] wr_data_full;
    logic [      FULL_W-1:0] row_rd_data   [ROWS];
    logic [      FULL_W-1:0] rd_data_full;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign macro_wr_addr = wr_addr[MACRO_ADDR_W-1:0];
      assign macro_rd_addr = rd_addr[MACRO_ADDR_W-1:0];
      assign wr_row        = ROW_W'(wr_addr >> MACRO_ADDR_W);
      assign rd_row        = ROW_W'(rd_addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
      assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
      assign wr_row        = '0;
      assign rd_row        = '0;
    end

    assign wr_data_full = FULL_W'(wr_data);

    // Only the row that was read drives the output
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row == ROW_W'(row));
      assign row_rd_en = rd_en && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wr_data;
        logic [MACRO_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_full[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rd_data[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd_data;

        if (MACRO == 0) begin : g_rf128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (macro_rd_addr),
              .waddr_in (macro_wr_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ('1),
              .rdata_out(tile_rd_data)
          );
        end else if (MACRO == 1) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (macro_rd_addr),
              .waddr_in (macro_wr_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ('1),
              .rdata_out(tile_rd_data)
          );
        end else begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (macro_rd_addr),
              .waddr_in (macro_wr_addr),
              .wdata_in (tile_wr_data),
              .wmask_in ('1),
              .rdata_out(tile_rd_data)
          );
        end
      end
    end

    assign rd_data_full = row_rd_data[rd_row_q];
    assign rd_data = rd_data_full[WIDTH-1:0];

    if (FULL_W > WIDTH) begin : g_pad
      logic [FULL_W-WIDTH-1:0] rd_data_pad_unused;
      assign rd_data_pad_unused = rd_data_full[FULL_W-1:WIDTH];
    end

  end

endmodule
