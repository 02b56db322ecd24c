// Single-port RAM with registered read data.
// One access per cycle, a read when en is high and wr_en low, a write when
// both are high. Up to 4,096 bits the array is built from flops, and
// larger arrays tile the ASAP7 single-port macros, which have no write mask.
// rd_data is valid in the cycle after a read and holds until the next access.
// It is undefined after a write. The contents are never reset.
module kgl_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned MACRO_COUNT = 4;

  // Macro choices, in order of preference on a tie
  localparam int unsigned MACRO_DEPTHS[MACRO_COUNT] = '{256, 256, 256, 512};
  localparam int unsigned MACRO_WIDTHS[MACRO_COUNT] = '{128, 32, 64, 8};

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

  logic rd_en;

  assign rd_en = en && !wr_en;

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (en && wr_en) begin
        mem_q[addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem_q[addr];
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

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] rd_row_q;
    logic [      FULL_W-1:0] wr_data_full;
    logic [      FULL_W-1:0] row_rd_data  [ROWS];
    logic [      FULL_W-1:0] rd_data_full;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row        = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row        = '0;
    end

    assign wr_data_full = FULL_W'(wr_data);

    // Only the row that was read drives the output
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= row;
      end
    end

    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic row_en;

      assign row_en = en && (row == ROW_W'(tile_row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wr_data;
        logic [MACRO_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_full[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rd_data[tile_row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd_data;

        if (MACRO == 0) begin : g_ram256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(macro_addr),
              .wd_in  (tile_wr_data),
              .rd_out (tile_rd_data)
          );
        end else if (MACRO == 1) begin : g_ram256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(macro_addr),
              .wd_in  (tile_wr_data),
              .rd_out (tile_rd_data)
          );
        end else if (MACRO == 2) begin : g_ram256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(macro_addr),
              .wd_in  (tile_wr_data),
              .rd_out (tile_rd_data)
          );
        end else begin : g_ram512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(macro_addr),
              .wd_in  (tile_wr_data),
              .rd_out (tile_rd_data)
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
