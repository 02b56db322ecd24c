// Global registers
module kgl_ctrl_regs
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS   = 16,
    parameter int unsigned SAMPLE_WIDTH = 14,
    parameter int unsigned MERGE_DEPTH  = 128
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input logic apb_regs_write,
    input logic [8:0] apb_regs_word,
    input logic [31:0] apb_regs_wdata,
    input logic apb_regs_time_read,
    input logic apb_regs_table_step,
    output logic [31:0] regs_apb_data,
    output logic [31:0] regs_apb_live_data,

    // Values shown in registers
    input logic status_regs_idle,
    input logic [NUM_BLOCKS-1:0] blocks_regs_commit_pending,
    input kgl_count_t time_regs_count_next,
    input logic [31:0] time_regs_frame_number_next,
    input logic [31:0] counters_regs_global_data,
    input logic [31:0] casc_regs_data,
    input logic [NUM_BLOCKS-1:0][WALK_W-1:0] lane_ctrl_walk_data,

    // Quanta apply at frame boundaries or while the run bit is clear
    input logic time_regs_egress_apply,

    // Settings
    output logic regs_run,
    output logic regs_singles,
    output logic regs_snapshot,
    output kgl_count_t regs_sync_value,
    output logic [31:0] regs_frame_period,
    output kgl_coinc_cfg_t regs_coinc_cfg,
    output logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] regs_pair_map,
    output logic [7:0][31:0] regs_casc_settings,
    output logic [ENERGY_SHIFT_W-1:0] regs_energy_shift,
    output logic [6:0] regs_high_water,
    output logic [3:0][QUANTUM_W-1:0] regs_quantum,
    output kgl_table_e regs_table_select,
    output logic [BLOCK_W-1:0] regs_table_block,
    output logic [TABLE_INDEX_W-1:0] regs_table_index,
    output logic [NUM_BLOCKS-1:0] regs_blocks_commit_set
);

  // Register words, offset / 4
  localparam logic [8:0] WORD_ID = 9'd0;
  localparam logic [8:0] WORD_BUILD = 9'd1;
  localparam logic [8:0] WORD_CTRL = 9'd2;
  localparam logic [8:0] WORD_STATUS = 9'd3;
  localparam logic [8:0] WORD_SYNC_VALUE_LO = 9'd4;
  localparam logic [8:0] WORD_SYNC_VALUE_HI = 9'd5;
  localparam logic [8:0] WORD_TIME_LO = 9'd6;
  localparam logic [8:0] WORD_TIME_HI = 9'd7;
  localparam logic [8:0] WORD_FRAME_PERIOD = 9'd8;
  localparam logic [8:0] WORD_FRAME_NUMBER = 9'd9;
  localparam logic [8:0] WORD_COMMIT = 9'd10;
  localparam logic [8:0] WORD_COINC_WINDOW = 9'd12;
  localparam logic [8:0] WORD_COINC_DELAY = 9'd13;
  localparam logic [8:0] WORD_COINC_POLICY = 9'd14;
  localparam logic [8:0] WORD_ENERGY_WINDOW = 9'd15;
  localparam logic [8:0] WORD_ENERGY_SHIFT = 9'd16;
  localparam logic [8:0] WORD_HIGH_WATER = 9'd17;
  localparam logic [8:0] WORD_QUANTUM = 9'd20;
  localparam logic [8:0] WORD_TABLE_ADDR = 9'd24;
  localparam logic [8:0] WORD_TABLE_DATA = 9'd25;
  localparam logic [8:0] WORD_PAIR_MAP = 9'd32;
  localparam logic [8:0] WORD_COUNTERS = 9'd64;
  localparam logic [8:0] WORD_CASC = 9'd128;

  localparam logic [31:0] ID_VALUE = 32'h4B47_4C01;
  localparam logic [31:0] BUILD_VALUE = {
    6'd0, 10'(MERGE_DEPTH), 3'd0, 5'(SAMPLE_WIDTH), 2'd0, 6'(NUM_BLOCKS)
  };
  localparam logic [3:0][QUANTUM_W-1:0] QUANTUM_RESET = {
    QUANTUM_W'(64), QUANTUM_W'(64), QUANTUM_W'(96), QUANTUM_W'(96)
  };
  localparam kgl_coinc_cfg_t COINC_RESET = '{
      window: COINC_WINDOW_W'(32),
      delay: COINC_DELAY_W'(256),
      policy: POLICY_ALL_PAIRS,
      prompt_enable: 1'b1,
      delayed_enable: 1'b1,
      energy_low: '0,
      energy_high: '1,
      ring_enable: 1'b0,
      ring_position: 1'b0
  };

  logic run_q;
  logic singles_q;
  logic snapshot_q;
  kgl_count_t sync_value_q;
  logic [15:0] time_high_q;
  logic [31:0] frame_period_q;
  kgl_coinc_cfg_t coinc_q;
  logic [ENERGY_SHIFT_W-1:0] energy_shift_q;
  logic [6:0] high_water_q;
  logic [3:0][QUANTUM_W-1:0] quantum_shadow_q;
  logic [3:0][QUANTUM_W-1:0] quantum_active_q;
  kgl_table_e table_select_q;
  logic [BLOCK_W-1:0] table_block_q;
  logic [TABLE_INDEX_W-1:0] table_index_q;
  logic [TABLE_INDEX_W-1:0] table_index_next;
  logic [NUM_BLOCKS-1:0][31:0] pair_map_q;

  logic [4:0] pair_index;
  logic [1:0] quantum_index;
  logic [WALK_W-1:0] walk_data;

  // Read values of the settings in the cascade digest
  logic [31:0] sync_low_word;
  logic [31:0] sync_high_word;
  logic [31:0] window_word;
  logic [31:0] delay_word;
  logic [31:0] policy_word;
  logic [31:0] energy_window_word;
  logic [31:0] energy_shift_word;

  assign pair_index = apb_regs_word[4:0];
  assign quantum_index = apb_regs_word[1:0];

  // Writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      singles_q <= 1'b0;
      snapshot_q <= 1'b0;
      sync_value_q <= '0;
      frame_period_q <= '0;
      coinc_q <= COINC_RESET;
      energy_shift_q <= '0;
      high_water_q <= 7'd48;
      quantum_shadow_q <= QUANTUM_RESET;
    end else begin
      // The ring fields are formed in kgl_ctrl from CASC_CTRL
      coinc_q.ring_enable   <= 1'b0;
      coinc_q.ring_position <= 1'b0;
      if (apb_regs_write) begin
        unique case (apb_regs_word)
          WORD_CTRL: begin
            run_q <= apb_regs_wdata[0];
            singles_q <= apb_regs_wdata[1];
            snapshot_q <= apb_regs_wdata[2];
          end
          WORD_SYNC_VALUE_LO: sync_value_q[31:0] <= apb_regs_wdata;
          WORD_SYNC_VALUE_HI: sync_value_q[47:32] <= apb_regs_wdata[15:0];
          WORD_FRAME_PERIOD: frame_period_q <= apb_regs_wdata;
          WORD_COINC_WINDOW: coinc_q.window <= apb_regs_wdata[7:0];
          WORD_COINC_DELAY: coinc_q.delay <= apb_regs_wdata[10:0];
          WORD_COINC_POLICY: begin
            coinc_q.policy <= kgl_policy_e'(apb_regs_wdata[1:0]);
            coinc_q.prompt_enable <= apb_regs_wdata[4];
            coinc_q.delayed_enable <= apb_regs_wdata[5];
          end
          WORD_ENERGY_WINDOW: begin
            coinc_q.energy_low  <= apb_regs_wdata[15:0];
            coinc_q.energy_high <= apb_regs_wdata[31:16];
          end
          WORD_ENERGY_SHIFT: energy_shift_q <= apb_regs_wdata[3:0];
          WORD_HIGH_WATER: high_water_q <= apb_regs_wdata[6:0];
          WORD_QUANTUM, WORD_QUANTUM + 9'd1, WORD_QUANTUM + 9'd2, WORD_QUANTUM + 9'd3: begin
            quantum_shadow_q[quantum_index] <= apb_regs_wdata[15:0];
          end
          default: ;
        endcase
      end
    end
  end

  // Table address, stepped after every TABLE_DATA access
  always_comb begin
    table_index_next = table_index_q;
    if (apb_regs_write && apb_regs_word == WORD_TABLE_ADDR) begin
      table_index_next = apb_regs_wdata[11:0];
    end else if (apb_regs_table_step) begin
      table_index_next = table_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_select_q <= TABLE_WALK;
      table_block_q  <= '0;
      table_index_q  <= '0;
    end else begin
      if (apb_regs_write && apb_regs_word == WORD_TABLE_ADDR) begin
        table_select_q <= kgl_table_e'(apb_regs_wdata[25:24]);
        table_block_q  <= apb_regs_wdata[20:16];
      end
      table_index_q <= table_index_next;
    end
  end

  for (genvar row = 0; row < NUM_BLOCKS; row++) begin : g_pair_row
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pair_map_q[row] <= '1;
      end else if (apb_regs_write && apb_regs_word == WORD_PAIR_MAP + 9'(row)) begin
        pair_map_q[row] <= apb_regs_wdata;
      end
    end

    // Both rows must allow a pair
    for (genvar column = 0; column < NUM_BLOCKS; column++) begin : g_pair_column
      assign regs_pair_map[row][column] = pair_map_q[row][column] && pair_map_q[column][row];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_active_q <= QUANTUM_RESET;
    end else if (time_regs_egress_apply) begin
      quantum_active_q <= quantum_shadow_q;
    end
  end

  // TIME_HI holds the upper count bits of the last TIME_LO read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_high_q <= '0;
    end else if (apb_regs_time_read) begin
      time_high_q <= time_regs_count_next[47:32];
    end
  end

  assign regs_blocks_commit_set = (apb_regs_write && apb_regs_word == WORD_COMMIT) ?
      apb_regs_wdata[NUM_BLOCKS-1:0] : '0;

  // Reads
  assign sync_low_word = sync_value_q[31:0];
  assign sync_high_word = {16'd0, sync_value_q[47:32]};
  assign window_word = 32'(coinc_q.window);
  assign delay_word = 32'(coinc_q.delay);
  assign policy_word = {26'd0, coinc_q.delayed_enable, coinc_q.prompt_enable, 2'd0, coinc_q.policy};
  assign energy_window_word = {coinc_q.energy_high, coinc_q.energy_low};
  assign energy_shift_word = 32'(energy_shift_q);

  always_comb begin
    walk_data = '0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (table_block_q == BLOCK_W'(block)) begin
        walk_data = lane_ctrl_walk_data[block];
      end
    end
  end

  always_comb begin
    regs_apb_data = '0;
    if (apb_regs_word >= WORD_CASC) begin
      regs_apb_data = casc_regs_data;
    end else if (apb_regs_word >= WORD_COUNTERS) begin
      regs_apb_data = counters_regs_global_data;
    end else if (apb_regs_word >= WORD_PAIR_MAP) begin
      for (int row = 0; row < int'(NUM_BLOCKS); row++) begin
        if (pair_index == 5'(row)) begin
          regs_apb_data = pair_map_q[row];
        end
      end
    end else begin
      unique case (apb_regs_word)
        WORD_ID: regs_apb_data = ID_VALUE;
        WORD_BUILD: regs_apb_data = BUILD_VALUE;
        WORD_CTRL: regs_apb_data[2:0] = {snapshot_q, singles_q, run_q};
        WORD_STATUS: regs_apb_data[1:0] = {|blocks_regs_commit_pending, status_regs_idle};
        WORD_SYNC_VALUE_LO: regs_apb_data = sync_low_word;
        WORD_SYNC_VALUE_HI: regs_apb_data = sync_high_word;
        WORD_TIME_HI: regs_apb_data[15:0] = time_high_q;
        WORD_FRAME_PERIOD: regs_apb_data = frame_period_q;
        WORD_COMMIT: regs_apb_data[NUM_BLOCKS-1:0] = blocks_regs_commit_pending;
        WORD_COINC_WINDOW: regs_apb_data = window_word;
        WORD_COINC_DELAY: regs_apb_data = delay_word;
        WORD_COINC_POLICY: regs_apb_data = policy_word;
        WORD_ENERGY_WINDOW: regs_apb_data = energy_window_word;
        WORD_ENERGY_SHIFT: regs_apb_data = energy_shift_word;
        WORD_HIGH_WATER: regs_apb_data[6:0] = high_water_q;
        WORD_QUANTUM, WORD_QUANTUM + 9'd1, WORD_QUANTUM + 9'd2, WORD_QUANTUM + 9'd3: begin
          regs_apb_data[15:0] = quantum_shadow_q[quantum_index];
        end
        WORD_TABLE_ADDR: begin
          regs_apb_data[11:0]  = table_index_q;
          regs_apb_data[20:16] = table_block_q;
          regs_apb_data[25:24] = table_select_q;
        end
        WORD_TABLE_DATA: begin
          if (table_select_q == TABLE_WALK) begin
            regs_apb_data[WALK_W-1:0] = walk_data;
          end
        end
        default: ;
      endcase
    end
  end

  // The time base moves during the access, so these words are taken from the
  // next values in the cycle before completion
  always_comb begin
    regs_apb_live_data = '0;
    if (apb_regs_word == WORD_TIME_LO) begin
      regs_apb_live_data = time_regs_count_next[31:0];
    end else if (apb_regs_word == WORD_FRAME_NUMBER) begin
      regs_apb_live_data = time_regs_frame_number_next;
    end
  end

  assign regs_run = run_q;
  assign regs_singles = singles_q;
  assign regs_snapshot = snapshot_q;
  assign regs_sync_value = sync_value_q;
  assign regs_frame_period = frame_period_q;
  // Policy 3 is read back as written but acts as all pairs
  always_comb begin
    regs_coinc_cfg = coinc_q;
    if (coinc_q.policy == kgl_policy_e'(2'd3)) begin
      regs_coinc_cfg.policy = POLICY_ALL_PAIRS;
    end
  end
  assign regs_energy_shift = energy_shift_q;
  assign regs_casc_settings = {
    energy_shift_word,
    energy_window_word,
    policy_word,
    delay_word,
    window_word,
    sync_high_word,
    sync_low_word,
    BUILD_VALUE
  };
  assign regs_high_water = high_water_q;
  assign regs_quantum = quantum_active_q;
  assign regs_table_select = table_select_q;
  assign regs_table_block = table_block_q;
  assign regs_table_index = table_index_q;

endmodule
