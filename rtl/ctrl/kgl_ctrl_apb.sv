// APB4 slave of the register map.
// The request is captured in the setup cycle, decoded and read from every
// register file in the next, then checked and narrowed to one word, so pready
// rises in the third access cycle. The time base and frame number are read in
// the check cycle instead. Writes take effect at the end of the last cycle.
// Position and calibration accesses wait for the block builder's port.
//
// Table writes and reset: the walk, position and calibration tables keep
// their contents through reset, and the reset assertion reaches the flops in
// any order. So everything that decides a table write, its table, block,
// entry and data comes either from flops without reset (the captured
// request, and copies of TABLE_ADDR that are loaded again from the register
// only in the first cycle after reset) or from one-bit flags whose reset
// value means 'no write', which an early reset can only clear. The access
// states are such flags too, one flop each, so a reset that reaches some of
// them leaves the state it was or idle, never another state.
module kgl_ctrl_apb
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // Request to the register files, held from the decode cycle to completion
    output logic [8:0] apb_regs_word,
    output logic [31:0] apb_regs_wdata,
    output logic apb_regs_write,
    output logic apb_regs_time_read,
    output logic apb_regs_table_step,
    output logic [5:0] apb_blocks_word,
    output logic [BLOCK_W-1:0] apb_blocks_index,
    output logic apb_blocks_write,
    input logic [31:0] regs_apb_data,
    input logic [31:0] regs_apb_live_data,
    input logic [NUM_BLOCKS-1:0][31:0] blocks_apb_data,

    // State that decides errors
    input logic regs_apb_run,
    input logic status_apb_idle,
    input logic [COINC_WINDOW_W-1:0] regs_apb_coinc_window,
    input logic [COINC_DELAY_W-1:0] regs_apb_coinc_delay,
    input kgl_table_e regs_apb_table_select,
    input logic [BLOCK_W-1:0] regs_apb_table_block,
    input logic [TABLE_INDEX_W-1:0] regs_apb_table_index,

    // Walk tables in the lanes
    output logic [NUM_BLOCKS-1:0] ctrl_lane_walk_write,
    output logic [4:0] ctrl_lane_walk_index,
    output logic [WALK_W-1:0] ctrl_lane_walk_data,

    // Position and calibration tables in the block builder
    output logic ctrl_build_table_valid,
    output kgl_table_req_t ctrl_build_table_req,
    input logic build_ctrl_table_done,
    input logic [31:0] build_ctrl_table_data
);

  // Global words, offset / 4
  localparam logic [8:0] WORD_TIME_LO = 9'd6;
  localparam logic [8:0] WORD_FRAME_NUMBER = 9'd9;
  localparam logic [8:0] WORD_COINC_WINDOW = 9'd12;
  localparam logic [8:0] WORD_COINC_DELAY = 9'd13;
  localparam logic [8:0] WORD_ENERGY_SHIFT = 9'd16;
  localparam logic [8:0] WORD_TABLE_ADDR = 9'd24;
  localparam logic [8:0] WORD_TABLE_DATA = 9'd25;
  localparam logic [8:0] WORD_PAIR_MAP = 9'd32;
  localparam logic [8:0] WORD_COUNTERS = 9'd64;
  localparam logic [8:0] GLOBAL_COUNTERS = 9'd6;
  localparam logic [8:0] WORD_CASC = 9'd128;
  localparam logic [8:0] WORD_CASC_SLACK = 9'd129;
  localparam logic [8:0] WORD_CASC_STATUS = 9'd130;
  localparam logic [8:0] WORD_CASC_COUNTERS = 9'd132;
  localparam logic [8:0] CASC_COUNTERS = 9'd7;
  localparam logic [8:0] WORD_CASC_PAIR_MAP = 9'd256;

  // Block words, offset / 4
  localparam logic [5:0] WORD_COARSE_OFFSET = 6'd9;
  localparam logic [5:0] WORD_BLK_STATUS = 6'd28;
  localparam logic [5:0] WORD_BLOCK_COUNTERS = 6'd32;
  localparam logic [5:0] BLOCK_COUNTERS = 6'd16;

  // Table sizes
  localparam int unsigned WALK_ENTRIES_LOG = 5;
  localparam int unsigned CALIBRATION_ENTRIES_LOG = 8;
  localparam int unsigned CALIBRATION_W = 25;
  localparam int unsigned DELAY_MAX = COINC_DELAY_MAX;

  // Mapped, read-only and run-static words of the global page
  function automatic logic global_mapped(input logic [8:0] word);
    if (word >= WORD_CASC_PAIR_MAP) begin
      return 32'(word - WORD_CASC_PAIR_MAP) < 4 * NUM_BLOCKS;
    end else if (word >= WORD_CASC) begin
      return word < WORD_CASC_COUNTERS + CASC_COUNTERS && word != WORD_CASC_STATUS + 9'd1;
    end else if (word >= WORD_COUNTERS) begin
      return word < WORD_COUNTERS + GLOBAL_COUNTERS;
    end else if (word >= WORD_PAIR_MAP) begin
      return 32'(word - WORD_PAIR_MAP) < NUM_BLOCKS;
    end
    unique case (word)
      9'd11, 9'd18, 9'd19, 9'd26, 9'd27, 9'd28, 9'd29, 9'd30, 9'd31: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic global_read_only(input logic [8:0] word);
    if (word >= WORD_CASC_PAIR_MAP) begin
      return 1'b0;
    end else if (word >= WORD_CASC) begin
      return word >= WORD_CASC_STATUS;
    end else if (word >= WORD_COUNTERS) begin
      return 1'b1;
    end
    unique case (word)
      9'd0, 9'd1, 9'd3, 9'd6, 9'd7, 9'd9: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic global_run_static(input logic [8:0] word);
    return (word >= WORD_COINC_WINDOW && word <= WORD_ENERGY_SHIFT) ||
        (word >= WORD_PAIR_MAP && word < WORD_COUNTERS) ||
        word == WORD_CASC || word == WORD_CASC_SLACK || word >= WORD_CASC_PAIR_MAP;
  endfunction

  // Access states, one flop each, with none set for idle. The done state
  // is pready_q.
  logic decode_q;
  logic check_q;
  logic table_q;
  logic idle;
  logic setup;
  logic write_q;
  logic [15:0] address_q;
  logic [31:0] wdata_q;
  logic [3:0] strobe_q;

  // Decode of the captured address
  logic aligned;
  logic global_page;
  logic block_page;
  logic [BLOCK_W-1:0] block_index;
  logic [8:0] global_word;
  logic [5:0] block_word;
  logic mapped;
  logic read_only;
  logic run_static;
  logic time_low;
  logic live;

  logic synced_q;

  // Copies of TABLE_ADDR without reset
  kgl_table_e table_select_q;
  logic [BLOCK_W-1:0] table_block_q;
  logic [TABLE_INDEX_W-1:0] table_index_q;
  logic [TABLE_INDEX_W-1:0] table_index_next;
  logic table_addr_ok_q;
  logic table_step_ok_q;

  logic global_s2_q;
  logic mapped_s2_q;
  logic read_only_s2_q;
  logic run_static_s2_q;
  logic table_data_s2_q;
  logic walk_s2_q;
  logic time_low_s2_q;
  logic live_s2_q;
  logic [31:0] global_data_s2_q;
  logic [NUM_BLOCKS-1:0][31:0] block_data_s2_q;

  // Checks
  logic coinc_bad;
  logic slack_bad;
  logic table_bad;
  logic static_error;
  logic table_port;
  logic [31:0] read_data;
  logic [31:0] table_data_masked;

  logic error_q;
  logic run_static_write_q;
  logic table_data_q;
  logic pready_q;
  logic [31:0] prdata_q;
  logic table_valid_q;
  kgl_table_req_t table_req_q;

  logic slave_error;
  logic commit;
  logic [31-CALIBRATION_W:0] table_data_unused;

  assign table_data_unused = build_ctrl_table_data[31:CALIBRATION_W];

  assign aligned = address_q[1:0] == 2'b00;
  assign global_page = address_q[15:12] == 4'h0;
  assign block_page = address_q[15:14] == 2'b00 &&
      (address_q[13:12] == 2'b01 || address_q[13:12] == 2'b10);
  assign block_index = {address_q[13], address_q[11:8]};
  assign global_word = address_q[10:2];
  assign block_word = address_q[7:2];
  assign time_low = global_page && !address_q[11] && global_word == WORD_TIME_LO;
  assign live = time_low || (global_page && !address_q[11] && global_word == WORD_FRAME_NUMBER);

  always_comb begin
    mapped = 1'b0;
    read_only = 1'b0;
    run_static = 1'b0;
    if (global_page) begin
      mapped = !address_q[11] && global_mapped(global_word);
      read_only = global_read_only(global_word);
      run_static = global_run_static(global_word);
    end else if (block_page) begin
      mapped = 32'(block_index) < NUM_BLOCKS &&
          (block_word <= WORD_BLK_STATUS ||
           (block_word >= WORD_BLOCK_COUNTERS &&
            block_word < WORD_BLOCK_COUNTERS + BLOCK_COUNTERS));
      read_only = block_word >= WORD_BLK_STATUS;
      run_static = block_word == WORD_COARSE_OFFSET;
    end
  end

  // Access sequence: decode, check, then the table port or done. An access
  // is taken in its setup cycle, or in the first cycle after reset from a
  // master that holds it over the reset. An idle slave never takes an access
  // in its access phase at other times, so an asserting reset that clears
  // the access states before synced_q cannot have an access that has been
  // served decoded and served again.
  assign idle  = !(decode_q || check_q || table_q || pready_q);
  assign setup = idle && apb_psel && (!apb_penable || !synced_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q <= 1'b0;
      check_q  <= 1'b0;
      table_q  <= 1'b0;
    end else begin
      decode_q <= setup;
      check_q  <= decode_q;
      table_q  <= (check_q && table_port) || (table_q && !build_ctrl_table_done);
    end
  end

  // Request capture as the access is taken. Only the write bit has a reset: the
  // address, data and strobes are read only while an access is under way,
  // and without reset an asserting reset cannot turn them into another
  // access's.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else if (setup) begin
      write_q <= apb_pwrite;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      address_q <= apb_paddr;
      wdata_q   <= apb_pwdata;
      strobe_q  <= apb_pstrb;
    end
  end

  // The first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced_q <= 1'b0;
    end else begin
      synced_q <= 1'b1;
    end
  end

  // Decode and first read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_s2_q <= 1'b0;
      mapped_s2_q <= 1'b0;
      read_only_s2_q <= 1'b0;
      run_static_s2_q <= 1'b0;
      table_data_s2_q <= 1'b0;
      walk_s2_q <= 1'b0;
      time_low_s2_q <= 1'b0;
      live_s2_q <= 1'b0;
      global_data_s2_q <= '0;
      block_data_s2_q <= '0;
    end else if (decode_q) begin
      global_s2_q <= global_page;
      mapped_s2_q <= mapped && aligned;
      read_only_s2_q <= read_only;
      run_static_s2_q <= run_static;
      table_data_s2_q <= global_page && global_word == WORD_TABLE_DATA;
      walk_s2_q <= write_q && aligned && global_page && !address_q[11] &&
          global_word == WORD_TABLE_DATA && strobe_q == 4'hF;
      time_low_s2_q <= time_low && aligned;
      live_s2_q <= live;
      global_data_s2_q <= regs_apb_data;
      block_data_s2_q <= blocks_apb_data;
    end
  end

  // Checks on the values standing when the access is checked
  always_comb begin
    coinc_bad = 1'b0;
    if (global_s2_q && write_q && global_word == WORD_COINC_DELAY) begin
      coinc_bad = wdata_q[10:0] == '0 || 32'(wdata_q[10:0]) > DELAY_MAX ||
          {wdata_q[10:0], 6'd0} <= 17'({regs_apb_coinc_window, 1'b0});
    end else if (global_s2_q && write_q && global_word == WORD_COINC_WINDOW) begin
      coinc_bad = {regs_apb_coinc_delay, 6'd0} <= 17'({wdata_q[7:0], 1'b0});
    end
  end

  assign slack_bad = global_s2_q && write_q && global_word == WORD_CASC_SLACK &&
      wdata_q[CASC_SLACK_W-1:0] < CASC_SLACK_W'(CASC_SLACK_MIN);

  always_comb begin
    table_bad = 32'(table_block_q) >= NUM_BLOCKS;
    unique case (table_select_q)
      TABLE_WALK: begin
        table_bad = table_bad || table_index_q >= TABLE_INDEX_W'(1 << WALK_ENTRIES_LOG);
      end
      TABLE_POSITION: ;
      TABLE_CALIBRATION: begin
        table_bad = table_bad || table_index_q >= TABLE_INDEX_W'(1 << CALIBRATION_ENTRIES_LOG);
      end
      default: table_bad = 1'b1;
    endcase
  end

  assign static_error = !mapped_s2_q || (write_q && (read_only_s2_q || strobe_q != 4'hF)) ||
      coinc_bad || slack_bad || (table_data_s2_q && table_bad);
  assign table_port = table_data_s2_q && !static_error && table_select_q != TABLE_WALK;

  always_comb begin
    read_data = global_data_s2_q;
    if (live_s2_q) begin
      read_data = regs_apb_live_data;
    end else if (!global_s2_q) begin
      read_data = '0;
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        if (block_index == BLOCK_W'(block)) begin
          read_data = block_data_s2_q[block];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      run_static_write_q <= 1'b0;
      table_data_q <= 1'b0;
    end else if (check_q) begin
      error_q <= static_error;
      run_static_write_q <= write_q && run_static_s2_q;
      table_data_q <= table_data_s2_q;
    end
  end

  // TABLE_ADDR as the table accesses see it. The copies change with the
  // register, at the completion of a TABLE_ADDR write or a TABLE_DATA access,
  // from flags set in the check cycle, and take the register's value in the
  // first cycle after reset, when no access can be under way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_addr_ok_q <= 1'b0;
      table_step_ok_q <= 1'b0;
    end else if (check_q) begin
      table_addr_ok_q <= !static_error && write_q && global_s2_q && global_word == WORD_TABLE_ADDR;
      table_step_ok_q <= !static_error && table_data_s2_q;
    end
  end

  always_comb begin
    table_index_next = table_index_q;
    if (pready_q && table_addr_ok_q) begin
      table_index_next = wdata_q[11:0];
    end else if (pready_q && table_step_ok_q) begin
      table_index_next = table_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!synced_q) begin
      table_select_q <= regs_apb_table_select;
      table_block_q  <= regs_apb_table_block;
      table_index_q  <= regs_apb_table_index;
    end else begin
      if (pready_q && table_addr_ok_q) begin
        table_select_q <= kgl_table_e'(wdata_q[25:24]);
        table_block_q  <= wdata_q[20:16];
      end
      table_index_q <= table_index_next;
    end
  end

  // Table port: the valid bit is a one-cycle start, and the request, which
  // has no reset, holds until the block builder is done. A start is a pulse
  // so that a block builder whose state an asserting reset has cleared
  // cannot take the same request again.
  assign table_data_masked = table_select_q == TABLE_CALIBRATION ?
      {7'd0, build_ctrl_table_data[CALIBRATION_W-1:0]} :
      {24'd0, build_ctrl_table_data[CRYSTAL_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q <= 1'b0;
    end else begin
      table_valid_q <= check_q && synced_q && table_port;
    end
  end

  always_ff @(posedge clk) begin
    if (check_q && synced_q && table_port) begin
      table_req_q <= '{
          write: write_q,
          table_select: table_select_q,
          block: table_block_q,
          index: table_index_q,
          data: wdata_q
      };
    end
  end

  // Completion, the done state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      pready_q <= (check_q && !table_port) || (table_q && build_ctrl_table_done);
      if (check_q) begin
        prdata_q <= (write_q || static_error) ? '0 : read_data;
      end else if (table_q && build_ctrl_table_done) begin
        prdata_q <= write_q ? '0 : table_data_masked;
      end
    end
  end

  // Run-static writes are decided on the run bit and idle status of this cycle
  assign slave_error = error_q || (run_static_write_q && (regs_apb_run || !status_apb_idle));
  assign commit = pready_q && !slave_error;

  assign apb_pready = pready_q;
  assign apb_pslverr = pready_q && slave_error;
  assign apb_prdata = prdata_q;

  assign apb_regs_word = global_word;
  assign apb_regs_wdata = wdata_q;
  assign apb_regs_write = commit && write_q && global_s2_q;
  assign apb_regs_time_read = check_q && !write_q && time_low_s2_q;
  assign apb_regs_table_step = commit && table_data_q;
  assign apb_blocks_word = block_word;
  assign apb_blocks_index = block_index;
  assign apb_blocks_write = commit && write_q && !global_s2_q;

  // Walk writes
  logic [NUM_BLOCKS-1:0] walk_write_q;
  logic [4:0] walk_index_q;
  logic [WALK_W-1:0] walk_data_q;

  // Each block's strobe is a flop of its own, set in the check cycle for the
  // completion cycle. It is decided from one-bit flags that reset to 'no
  // write' and from the copies of TABLE_ADDR, and the index and data come
  // from flops without reset that hold from the check cycle. A reset that
  // reaches these flops at any time and in any order can then only drop the
  // write, never raise one or move it to another block or entry, which
  // matters because the walk array is not reset. Outside a write the index
  // follows the copy of TABLE_ADDR, for TABLE_DATA reads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_write_q <= '0;
    end else begin
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        walk_write_q[block] <= check_q && synced_q && walk_s2_q &&
            table_select_q == TABLE_WALK && table_block_q == BLOCK_W'(block) &&
            table_index_q < TABLE_INDEX_W'(1 << WALK_ENTRIES_LOG);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!check_q) begin
      walk_index_q <= table_index_next[4:0];
    end
    if (check_q) begin
      walk_data_q <= wdata_q[WALK_W-1:0];
    end
  end

  assign ctrl_lane_walk_write = walk_write_q;
  assign ctrl_lane_walk_index = walk_index_q;
  assign ctrl_lane_walk_data = walk_data_q;

  assign ctrl_build_table_valid = table_valid_q;
  assign ctrl_build_table_req = table_req_q;

endmodule
