// Position and calibration tables of the block builder.
// Every block has a position RAM (4,096 bytes as 256 words of 16 entries)
// and a calibration RAM (256 words). A lookup reads the position word at X,
// Y, picks the crystal byte and then reads the crystal's calibration word.
// Table accesses from kgl_ctrl use a RAM only in a cycle that no lookup of
// that block needs, and position writes read the word first because the RAM
// has no write mask. A write is decided a cycle ahead and its enable is a
// flop, so that an asserting reset cannot start one. The reset reaches the
// flops in any order, so the address and data of a write come from flops
// without reset (the request and the word read for it), the access states
// are one flop each (a reset that reaches some of them leaves the state it
// was or idle), an access starts only on the one-cycle start of kgl_ctrl,
// and in a write cycle the RAM address is the request's whatever the lookup
// flags say.
module kgl_build_tables
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    // Lookup request, a cycle before the position read data
    input logic anger_tables_valid_s13,
    input logic anger_tables_read_s13,
    input logic [BLOCK_W-1:0] anger_tables_block_s13,
    input logic [POSITION_W-1:0] anger_tables_x_s13,
    input logic [POSITION_W-1:0] anger_tables_y_s13,

    // Hit that may look up a position in the next cycle
    input logic anger_tables_valid_s12,
    input logic anger_tables_bypass_s12,
    input logic [BLOCK_W-1:0] anger_tables_block_s12,

    // Lookup result
    output logic [CRYSTAL_W-1:0] tables_build_crystal_s17,
    output logic [GAIN_W-1:0] tables_build_gain_s17,
    output logic signed [FINE_OFFSET_W-1:0] tables_build_fine_s17,
    output logic tables_build_enable_s17,

    // Table port
    input logic ctrl_build_table_valid,
    input kgl_table_req_t ctrl_build_table_req,
    output logic build_ctrl_table_done,
    output logic [31:0] build_ctrl_table_data
);

  localparam int unsigned POSITION_WORDS = 256;
  localparam int unsigned POSITION_WORD_W = 128;
  localparam int unsigned POSITION_ADDR_W = $clog2(POSITION_WORDS);
  localparam int unsigned BYTE_SELECT_W = TABLE_INDEX_W - POSITION_ADDR_W;
  localparam int unsigned CALIBRATION_WORDS = 256;
  localparam int unsigned CALIBRATION_W = 32;
  localparam int unsigned CALIBRATION_ADDR_W = $clog2(CALIBRATION_WORDS);
  localparam int unsigned CALIBRATION_ENTRY_W = 25;
  localparam int unsigned BLOCK_INDEX_W = $clog2(NUM_BLOCKS);
  localparam logic [GAIN_W-1:0] UNIT_GAIN = GAIN_W'(16384);

  // Calibration word fields
  typedef struct packed {
    logic enable;
    logic [FINE_OFFSET_W-1:0] fine;
    logic [GAIN_W-1:0] gain;
  } calibration_word_t;

  logic [NUM_BLOCKS-1:0] position_en;
  logic [NUM_BLOCKS-1:0] position_wr_en;
  logic [NUM_BLOCKS-1:0][POSITION_ADDR_W-1:0] position_addr;
  logic [NUM_BLOCKS-1:0][POSITION_WORD_W-1:0] position_rd_data;
  logic [NUM_BLOCKS-1:0] calibration_en;
  logic [NUM_BLOCKS-1:0] calibration_wr_en;
  logic [NUM_BLOCKS-1:0][CALIBRATION_ADDR_W-1:0] calibration_addr;
  logic [NUM_BLOCKS-1:0][CALIBRATION_W-1:0] calibration_rd_data;

  logic [POSITION_WORD_W-1:0] access_write_word;
  logic [CALIBRATION_W-1:0] access_write_calibration;

  // Lookup pipeline
  logic [NUM_BLOCKS-1:0] lookup_position_read;
  logic valid_s14;
  logic read_s14;
  logic [BLOCK_W-1:0] block_s14;
  logic [BYTE_SELECT_W-1:0] byte_s14;
  logic [CRYSTAL_W-1:0] bypass_crystal_s14;
  logic [POSITION_WORD_W-1:0] position_word_s14;

  logic valid_s15;
  logic read_s15;
  logic [BLOCK_W-1:0] block_s15;
  logic [CRYSTAL_W-1:0] crystal_s15;
  logic [NUM_BLOCKS-1:0] lookup_calibration_read;

  logic valid_s16;
  logic read_s16;
  logic [BLOCK_W-1:0] block_s16;
  logic [CRYSTAL_W-1:0] crystal_s16;
  calibration_word_t calibration_s16;

  logic [CRYSTAL_W-1:0] crystal_s17;
  logic [GAIN_W-1:0] gain_s17;
  logic signed [FINE_OFFSET_W-1:0] fine_s17;
  logic enable_s17;

  // Table access states, one flop each, with none set for idle. The done
  // state is access_done_q.
  logic access_issue_q;
  logic access_capture_q;
  logic access_write_q;
  logic access_done_q;
  logic access_unmapped;
  logic access_idle;
  logic access_start;
  kgl_table_req_t access_req_q;
  logic [POSITION_WORD_W-1:0] access_word_q;
  logic [31:0] access_data_q;
  logic access_position;
  logic access_calibration;
  logic [BLOCK_INDEX_W-1:0] access_block;
  logic access_block_ok;
  logic access_free;
  logic access_use;
  logic [NUM_BLOCKS-1:0] access_here;
  logic access_write;
  logic [POSITION_WORD_W-1:0] access_rd_word;
  logic [CALIBRATION_ENTRY_W-1:0] access_rd_calibration;
  logic [BYTE_SELECT_W-1:0] access_byte;

  // Table writes
  logic [NUM_BLOCKS-1:0] lookup_position_next;
  logic [NUM_BLOCKS-1:0] lookup_calibration_next;
  logic access_write_free;
  logic access_write_issue;
  logic [NUM_BLOCKS-1:0] position_write_q;
  logic [NUM_BLOCKS-1:0] calibration_write_q;

  assign access_position = access_req_q.table_select == TABLE_POSITION;
  assign access_calibration = access_req_q.table_select == TABLE_CALIBRATION;
  assign access_block = BLOCK_INDEX_W'(access_req_q.block);
  assign access_block_ok = 32'(access_req_q.block) < NUM_BLOCKS;
  assign access_byte = access_req_q.index[BYTE_SELECT_W-1:0];
  assign access_unmapped = !(access_position || access_calibration) || !access_block_ok;

  // Lookups go first, so an access waits while its RAM is read for a hit
  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      lookup_position_read[block] = anger_tables_valid_s13 && anger_tables_read_s13 &&
          (anger_tables_block_s13 == BLOCK_W'(block));
      lookup_calibration_read[block] = valid_s15 && read_s15 && (block_s15 == BLOCK_W'(block));
    end
  end

  always_comb begin
    access_free = 1'b0;
    if (access_position) begin
      access_free = !lookup_position_read[access_block];
    end else if (access_calibration) begin
      access_free = !lookup_calibration_read[access_block];
    end
  end

  assign access_write = access_write_q ||
      (access_issue_q && access_calibration && access_req_q.write);
  assign access_use = access_issue_q && !access_write && !access_unmapped && access_free;

  // Writes wait for a cycle in which no lookup of the block can read. The
  // position check takes every hit of the block at s12, because the sum check
  // of s13 is not known yet.
  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      lookup_position_next[block] = anger_tables_valid_s12 && !anger_tables_bypass_s12 &&
          (anger_tables_block_s12 == BLOCK_W'(block));
      lookup_calibration_next[block] = valid_s14 && read_s14 && (block_s14 == BLOCK_W'(block));
    end
  end

  always_comb begin
    access_write_free = 1'b0;
    if (access_position) begin
      access_write_free = !lookup_position_next[access_block];
    end else if (access_calibration) begin
      access_write_free = !lookup_calibration_next[access_block];
    end
  end

  assign access_write_issue = access_write && access_block_ok && access_write_free;

  // Write enables, one flop per RAM. Address and data come from the request
  // and the captured word, which have no reset, and no lookup of the block
  // runs in the write cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_write_q <= '0;
      calibration_write_q <= '0;
    end else begin
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        position_write_q[block] <= access_write_issue && access_position &&
            access_block == BLOCK_INDEX_W'(block);
        calibration_write_q[block] <= access_write_issue && access_calibration &&
            access_block == BLOCK_INDEX_W'(block);
      end
    end
  end

  // Position write data, one byte replaced in the word read before
  always_comb begin
    access_write_word = access_word_q;
    access_write_word[access_byte*CRYSTAL_W+:CRYSTAL_W] = access_req_q.data[CRYSTAL_W-1:0];
  end

  assign access_write_calibration = {
    {(CALIBRATION_W - CALIBRATION_ENTRY_W) {1'b0}}, access_req_q.data[CALIBRATION_ENTRY_W-1:0]
  };

  // RAM ports
  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      access_here[block] = access_use && (access_block == BLOCK_INDEX_W'(block));
    end
  end

  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      position_en[block] = lookup_position_read[block] ||
          (access_here[block] && access_position) || position_write_q[block];
      position_wr_en[block] = position_write_q[block];
      position_addr[block] = lookup_position_read[block] && !position_write_q[block] ?
          {anger_tables_y_s13, anger_tables_x_s13[POSITION_W-1:BYTE_SELECT_W]} :
          access_req_q.index[TABLE_INDEX_W-1:BYTE_SELECT_W];

      calibration_en[block] = lookup_calibration_read[block] ||
          (access_here[block] && access_calibration) || calibration_write_q[block];
      calibration_wr_en[block] = calibration_write_q[block];
      calibration_addr[block] = lookup_calibration_read[block] && !calibration_write_q[block] ?
          crystal_s15 : access_req_q.index[CALIBRATION_ADDR_W-1:0];
    end
  end

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    kgl_ram_1rw #(
        .DEPTH(POSITION_WORDS),
        .WIDTH(POSITION_WORD_W)
    ) u_position (
        .clk    (clk),
        .en     (position_en[block]),
        .wr_en  (position_wr_en[block]),
        .addr   (position_addr[block]),
        .wr_data(access_write_word),
        .rd_data(position_rd_data[block])
    );

    kgl_ram_1rw #(
        .DEPTH(CALIBRATION_WORDS),
        .WIDTH(CALIBRATION_W)
    ) u_calibration (
        .clk    (clk),
        .en     (calibration_en[block]),
        .wr_en  (calibration_wr_en[block]),
        .addr   (calibration_addr[block]),
        .wr_data(access_write_calibration),
        .rd_data(calibration_rd_data[block])
    );
  end

  // Lookup valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s14 <= 1'b0;
      valid_s15 <= 1'b0;
      valid_s16 <= 1'b0;
    end else begin
      valid_s14 <= anger_tables_valid_s13;
      valid_s15 <= valid_s14;
      valid_s16 <= valid_s15;
    end
  end

  // s14 position word arrives
  always_ff @(posedge clk) begin
    if (anger_tables_valid_s13) begin
      read_s14 <= anger_tables_read_s13;
      block_s14 <= anger_tables_block_s13;
      byte_s14 <= anger_tables_x_s13[BYTE_SELECT_W-1:0];
      bypass_crystal_s14 <= {
        anger_tables_y_s13[POSITION_W-1:2], anger_tables_x_s13[POSITION_W-1:2]
      };
    end
  end

  always_comb begin
    position_word_s14 = '0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (block_s14 == BLOCK_W'(block)) begin
        position_word_s14 = position_rd_data[block];
      end
    end
  end

  // s15 crystal, calibration read issued
  always_ff @(posedge clk) begin
    if (valid_s14) begin
      read_s15 <= read_s14;
      block_s15 <= block_s14;
      crystal_s15 <= read_s14 ? position_word_s14[byte_s14*CRYSTAL_W+:CRYSTAL_W] :
          bypass_crystal_s14;
    end
  end

  // s16 calibration word arrives
  always_ff @(posedge clk) begin
    if (valid_s15) begin
      read_s16 <= read_s15;
      block_s16 <= block_s15;
      crystal_s16 <= crystal_s15;
    end
  end

  always_comb begin
    calibration_s16 = '0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (block_s16 == BLOCK_W'(block)) begin
        calibration_s16 = calibration_rd_data[block][CALIBRATION_ENTRY_W-1:0];
      end
    end
  end

  // s17 calibration fields, unit gain and no offset when bypassed
  always_ff @(posedge clk) begin
    if (valid_s16) begin
      crystal_s17 <= crystal_s16;
      gain_s17 <= read_s16 ? calibration_s16.gain : UNIT_GAIN;
      fine_s17 <= read_s16 ? calibration_s16.fine : '0;
      enable_s17 <= read_s16 ? calibration_s16.enable : 1'b1;
    end
  end

  assign tables_build_crystal_s17 = crystal_s17;
  assign tables_build_gain_s17 = gain_s17;
  assign tables_build_fine_s17 = fine_s17;
  assign tables_build_enable_s17 = enable_s17;

  // Read data of the access block
  always_comb begin
    access_rd_word = '0;
    access_rd_calibration = '0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (access_block == BLOCK_INDEX_W'(block)) begin
        access_rd_word = position_rd_data[block];
        access_rd_calibration = calibration_rd_data[block][CALIBRATION_ENTRY_W-1:0];
      end
    end
  end

  // Access sequence: issue, capture the read word, write back when needed.
  // Requests for another table or an absent block complete at once, and a
  // calibration write is issued from the issue state. A start is taken only
  // when idle, so a control unit whose access state an asserting reset has
  // cleared cannot replace or restart an access under way.
  assign access_idle  = !(access_issue_q || access_capture_q || access_write_q || access_done_q);
  assign access_start = ctrl_build_table_valid && access_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_issue_q   <= 1'b0;
      access_capture_q <= 1'b0;
      access_write_q   <= 1'b0;
      access_done_q    <= 1'b0;
    end else begin
      access_issue_q <= access_start ||
          (access_issue_q && !access_unmapped && !access_write_issue && !access_use);
      access_capture_q <= access_use;
      access_write_q <= (access_capture_q && access_position && access_req_q.write) ||
          (access_write_q && !access_write_issue);
      access_done_q <= (access_issue_q && access_unmapped) ||
          (access_issue_q && access_write_issue) ||
          (access_capture_q && !(access_position && access_req_q.write)) ||
          (access_write_q && access_write_issue);
    end
  end

  always_ff @(posedge clk) begin
    if (access_start) begin
      access_req_q <= ctrl_build_table_req;
    end
  end

  always_ff @(posedge clk) begin
    if (access_issue_q) begin
      access_data_q <= '0;
    end else if (access_capture_q) begin
      access_data_q <= access_position ?
          32'(access_rd_word[access_byte*CRYSTAL_W+:CRYSTAL_W]) :
          32'(access_rd_calibration);
    end
  end

  // The word of a position access is taken in the cycle after its read
  always_ff @(posedge clk) begin
    if (access_capture_q && access_position) begin
      access_word_q <= access_rd_word;
    end
  end

  assign build_ctrl_table_done = access_done_q;
  assign build_ctrl_table_data = access_data_q;

endmodule
