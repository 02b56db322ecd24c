// Cascade registers, ring pair map and settings digest.
// The digest is a CRC-16 over the read values of the settings that both chips
// must share. A small engine feeds it one word per cycle and starts again
// after every write to one of those registers, and the digest output only
// moves when a pass completes, so the send side never sees a partial value.
module kgl_ctrl_casc
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input logic apb_casc_write,
    input logic [8:0] apb_casc_word,
    input logic [31:0] apb_casc_wdata,
    output logic [31:0] casc_regs_data,

    // Values shown in registers
    input kgl_casc_status_t casc_ctrl_status,
    input logic [31:0] counters_casc_data,

    // Global settings in the digest, read values in address order
    input logic [7:0][31:0] regs_casc_settings,
    input logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] regs_casc_pair_map,

    // Settings
    output kgl_casc_cfg_t ctrl_casc_cfg,
    output logic [2*NUM_BLOCKS-1:0][2*NUM_BLOCKS-1:0] ctrl_coinc_pair_map
);

  localparam int unsigned RING_BLOCKS = 2 * NUM_BLOCKS;
  localparam int unsigned MAP_WORDS = 2 * RING_BLOCKS;
  localparam int unsigned SETTINGS_WORDS = 8;
  localparam int unsigned DIGEST_WORDS = SETTINGS_WORDS + 1 + MAP_WORDS;
  localparam int unsigned DIGEST_INDEX_W = $clog2(DIGEST_WORDS);

  // Register words, offset / 4
  localparam logic [8:0] WORD_SYNC_VALUE_LO = 9'd4;
  localparam logic [8:0] WORD_SYNC_VALUE_HI = 9'd5;
  localparam logic [8:0] WORD_COINC_WINDOW = 9'd12;
  localparam logic [8:0] WORD_ENERGY_SHIFT = 9'd16;
  localparam logic [8:0] WORD_CASC_CTRL = 9'd128;
  localparam logic [8:0] WORD_CASC_SLACK = 9'd129;
  localparam logic [8:0] WORD_CASC_STATUS = 9'd130;
  localparam logic [8:0] WORD_CASC_COUNTERS = 9'd132;
  localparam logic [8:0] CASC_COUNTERS = 9'd7;
  localparam logic [8:0] WORD_CASC_PAIR_MAP = 9'd256;

  logic enable_q;
  logic position_q;
  logic [CASC_SLACK_W-1:0] slack_q;
  logic [MAP_WORDS-1:0][31:0] map_q;

  logic [7:0] map_index;
  logic map_write;

  assign map_index = apb_casc_word[7:0];
  assign map_write = apb_casc_write && apb_casc_word >= WORD_CASC_PAIR_MAP;

  // Writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q   <= 1'b0;
      position_q <= 1'b0;
    end else if (apb_casc_write && apb_casc_word == WORD_CASC_CTRL) begin
      enable_q   <= apb_casc_wdata[0];
      position_q <= apb_casc_wdata[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slack_q <= CASC_SLACK_W'(CASC_SLACK_RESET);
    end else if (apb_casc_write && apb_casc_word == WORD_CASC_SLACK) begin
      slack_q <= apb_casc_wdata[CASC_SLACK_W-1:0];
    end
  end

  for (genvar word = 0; word < MAP_WORDS; word++) begin : g_map_word
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        map_q[word] <= '1;
      end else if (map_write && map_index == 8'(word)) begin
        map_q[word] <= apb_casc_wdata;
      end
    end
  end

  // Reads
  always_comb begin
    casc_regs_data = '0;
    if (apb_casc_word >= WORD_CASC_PAIR_MAP) begin
      for (int word = 0; word < int'(MAP_WORDS); word++) begin
        if (map_index == 8'(word)) begin
          casc_regs_data = map_q[word];
        end
      end
    end else if (apb_casc_word >= WORD_CASC_COUNTERS &&
                 apb_casc_word < WORD_CASC_COUNTERS + CASC_COUNTERS) begin
      casc_regs_data = counters_casc_data;
    end else begin
      unique case (apb_casc_word)
        WORD_CASC_CTRL: casc_regs_data[1:0] = {position_q, enable_q};
        WORD_CASC_SLACK: casc_regs_data[CASC_SLACK_W-1:0] = slack_q;
        WORD_CASC_STATUS: begin
          casc_regs_data[2:0] = {
            casc_ctrl_status.timeout, casc_ctrl_status.peer_idle, casc_ctrl_status.split
          };
        end
        default: ;
      endcase
    end
  end

  // Pair map for kgl_coinc, folded so that both rows must allow a pair. With
  // the cascade off only the own blocks can meet.
  for (genvar row = 0; row < RING_BLOCKS; row++) begin : g_pair_row
    for (genvar column = 0; column < RING_BLOCKS; column++) begin : g_pair_column
      logic ring_allow;
      logic own_allow;

      assign ring_allow = map_q[2*row+column/32][column%32] && map_q[2*column+row/32][row%32];
      if (row < NUM_BLOCKS && column < NUM_BLOCKS) begin : g_own
        assign own_allow = regs_casc_pair_map[row][column];
      end else begin : g_remote
        assign own_allow = 1'b0;
      end
      assign ctrl_coinc_pair_map[row][column] = enable_q ? ring_allow : own_allow;
    end
  end

  // Digest restarts on a write to any word it covers
  logic digest_restart;
  logic [DIGEST_WORDS-1:0][31:0] digest_source;
  logic [31:0] digest_word;
  logic [15:0] crc_next;

  logic running_q;
  logic [DIGEST_INDEX_W-1:0] index_q;
  logic word_valid_q;
  logic word_last_q;
  logic [31:0] word_q;
  logic [15:0] crc_q;
  logic [CASC_DIGEST_W-1:0] digest_q;

  assign digest_restart = apb_casc_write && (apb_casc_word == WORD_SYNC_VALUE_LO ||
      apb_casc_word == WORD_SYNC_VALUE_HI ||
      (apb_casc_word >= WORD_COINC_WINDOW && apb_casc_word <= WORD_ENERGY_SHIFT) ||
      apb_casc_word == WORD_CASC_SLACK || apb_casc_word >= WORD_CASC_PAIR_MAP);

  assign digest_source = {map_q, 32'(slack_q), regs_casc_settings};

  always_comb begin
    digest_word = '0;
    for (int word = 0; word < int'(DIGEST_WORDS); word++) begin
      if (index_q == DIGEST_INDEX_W'(word)) begin
        digest_word = digest_source[word];
      end
    end
  end

  // Word fetch, one per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b1;
      index_q   <= '0;
    end else if (digest_restart) begin
      running_q <= 1'b1;
      index_q   <= '0;
    end else if (running_q) begin
      running_q <= index_q != DIGEST_INDEX_W'(DIGEST_WORDS - 1);
      index_q   <= index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      word_last_q  <= 1'b0;
      word_q       <= '0;
    end else begin
      word_valid_q <= running_q && !digest_restart;
      word_last_q  <= index_q == DIGEST_INDEX_W'(DIGEST_WORDS - 1);
      if (running_q) begin
        word_q <= digest_word;
      end
    end
  end

  // CRC step
  assign crc_next = casc_crc16_word(crc_q, word_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CASC_CRC_INIT;
    end else if (digest_restart) begin
      crc_q <= CASC_CRC_INIT;
    end else if (word_valid_q) begin
      crc_q <= crc_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      digest_q <= '0;
    end else if (word_valid_q && word_last_q && !digest_restart) begin
      digest_q <= crc_next;
    end
  end

  assign ctrl_casc_cfg = '{
          enable: enable_q,
          position: enable_q && position_q,
          slack: slack_q,
          digest: digest_q
      };

endmodule
