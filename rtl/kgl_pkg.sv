// Shared widths, records and enums of Kinglet-DAQ
package kgl_pkg;

  // Build limits
  localparam int unsigned MAX_BLOCKS = 32;
  localparam int unsigned MAX_SAMPLE_WIDTH = 16;
  localparam int unsigned BLOCK_W = 5;
  localparam int unsigned RING_BLOCK_W = BLOCK_W + 1;
  localparam int unsigned CHANNELS = 4;
  localparam int unsigned CHANNEL_W = 2;

  // Time: 48-bit sample count and 6-bit fraction
  localparam int unsigned SAMPLE_COUNT_W = 48;
  localparam int unsigned FRACTION_W = 6;
  localparam int unsigned TIME_W = SAMPLE_COUNT_W + FRACTION_W;
  localparam int unsigned MERGE_BOUND = 256;
  localparam int unsigned INSTANT_CYCLES = 4;

  typedef logic [SAMPLE_COUNT_W-1:0] kgl_count_t;
  typedef logic [TIME_W-1:0] kgl_time_t;

  // Channel chain widths at the largest sample width
  localparam int unsigned HIST_MAX_W = MAX_SAMPLE_WIDTH + 4;
  localparam int unsigned TRAP_MAX_W = MAX_SAMPLE_WIDTH + 9;
  localparam int unsigned ENERGY_CH_W = MAX_SAMPLE_WIDTH + 10;
  localparam int unsigned ENERGY_SUM_W = ENERGY_CH_W + 2;
  localparam int unsigned ENERGY_W = 16;
  localparam int unsigned CRYSTAL_W = 8;
  localparam int unsigned POSITION_W = 6;
  localparam int unsigned WALK_ENTRIES = 32;
  localparam int unsigned WALK_W = 8;
  localparam int unsigned FINE_OFFSET_W = 8;
  localparam int unsigned COARSE_OFFSET_W = 10;
  localparam int unsigned DT_W = 16;

  // Configuration field widths
  localparam int unsigned WINDOW_W = 6;
  localparam int unsigned GAP_W = 6;
  localparam int unsigned CFT_DELAY_W = 4;
  localparam int unsigned CFT_FRACTION_W = 8;
  localparam int unsigned WALK_SHIFT_W = 5;
  localparam int unsigned HOLDOFF_W = 8;
  localparam int unsigned BASELINE_LOG_W = 3;
  localparam int unsigned THRESHOLD_W = 20;
  localparam int unsigned INV_TAU_W = 16;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned STUCK_LIMIT_W = 16;
  localparam int unsigned TOKEN_RATE_W = 16;
  localparam int unsigned TOKEN_DEPTH_W = 8;
  localparam int unsigned RESERVED_W = 8;
  localparam int unsigned CAP_W = 10;
  localparam int unsigned SNAP_LEN_W = 6;
  localparam int unsigned PRESCALE_W = 8;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned COINC_WINDOW_W = 8;
  localparam int unsigned COINC_DELAY_W = 11;
  localparam int unsigned ENERGY_SHIFT_W = 4;

  // Effective hold-off limits and fixed intervals in sample instants
  localparam int unsigned HOLDOFF_MIN = 24;
  localparam int unsigned HOLDOFF_MAX = 192;
  localparam int unsigned DRAIN_INSTANTS = 32;
  localparam int unsigned SEARCH_EXTRA = 3;
  localparam int unsigned PAIR_RESOLUTION = 8;
  localparam int unsigned COINC_DELAY_MAX = 1024;

  // Block hit state
  typedef enum logic [2:0] {
    BLOCK_DISABLED = 3'd0,
    BLOCK_IDLE     = 3'd1,
    BLOCK_BUSY     = 3'd2,
    BLOCK_DRAIN    = 3'd3,
    BLOCK_SETTLE   = 3'd4,
    BLOCK_UNLOCKED = 3'd5
  } kgl_block_state_e;

  typedef enum logic [1:0] {
    POLICY_ALL_PAIRS = 2'd0,
    POLICY_KILL_ALL  = 2'd1,
    POLICY_HIGHEST   = 2'd2
  } kgl_policy_e;

  // Packet types in the header beat
  typedef enum logic [3:0] {
    PACKET_SINGLE     = 4'd0,
    PACKET_PROMPT     = 4'd1,
    PACKET_DELAYED    = 4'd2,
    PACKET_SNAPSHOT   = 4'd3,
    PACKET_FRAME_MARK = 4'd4
  } kgl_packet_e;

  // Egress classes
  typedef enum logic [1:0] {
    CLASS_PROMPT   = 2'd0,
    CLASS_DELAYED  = 2'd1,
    CLASS_SINGLES  = 2'd2,
    CLASS_SNAPSHOT = 2'd3
  } kgl_class_e;

  // Table select of the table access port
  typedef enum logic [1:0] {
    TABLE_WALK        = 2'd0,
    TABLE_POSITION    = 2'd1,
    TABLE_CALIBRATION = 2'd2
  } kgl_table_e;

  // Hit flags carried to the output records
  typedef struct packed {
    logic reserved;
    logic stuck;
    logic overrange;
    logic pileup;
  } kgl_flags_t;

  // Lane to block builder
  typedef struct packed {
    kgl_time_t time_stamp;
    logic signed [CHANNELS-1:0][ENERGY_CH_W-1:0] energy;
    logic [CHANNEL_W-1:0] timing_channel;
    logic [CHANNELS-1:0] qualified;
    kgl_flags_t flags;
  } kgl_hit_t;

  // Calibrated single, from the block builder to egress
  typedef struct packed {
    kgl_time_t time_stamp;
    logic [BLOCK_W-1:0] block;
    logic [CRYSTAL_W-1:0] crystal;
    logic [ENERGY_W-1:0] energy;
    logic [POSITION_W-1:0] position_x;
    logic [POSITION_W-1:0] position_y;
    kgl_flags_t flags;
  } kgl_single_t;

  // Single of the ring stream, from kgl_cascade to kgl_coinc, with its global block
  typedef struct packed {
    kgl_time_t time_stamp;
    logic [RING_BLOCK_W-1:0] block;
    logic [CRYSTAL_W-1:0] crystal;
    logic [ENERGY_W-1:0] energy;
    kgl_flags_t flags;
  } kgl_ring_single_t;

  // Coincidence record, from kgl_coinc to egress
  typedef struct packed {
    logic delayed;
    kgl_ring_single_t single_a;
    kgl_ring_single_t single_b;
    logic signed [DT_W-1:0] time_difference;
  } kgl_coinc_t;

  // Per-channel active configuration
  typedef struct packed {
    logic [MAX_SAMPLE_WIDTH-1:0] pedestal;
    logic [GAIN_W-1:0] gain;
    logic [INV_TAU_W-1:0] inv_tau1;
    logic [INV_TAU_W-1:0] inv_tau2;
    logic [THRESHOLD_W-1:0] threshold;
  } kgl_channel_cfg_t;

  // Per-block active configuration of the lane
  typedef struct packed {
    logic enable;
    logic double_mwd;
    logic pileup_reject;
    logic snapshot_enable;
    logic singles_enable;
    logic table_bypass;
    logic [WINDOW_W-1:0] m1;
    logic [WINDOW_W-1:0] m2;
    logic [WINDOW_W-1:0] trap_length;
    logic [GAP_W-1:0] gap;
    logic [CFT_DELAY_W-1:0] cft_delay;
    logic [CFT_FRACTION_W-1:0] cft_fraction;
    logic [WALK_SHIFT_W-1:0] walk_shift;
    logic [HOLDOFF_W-1:0] holdoff;
    logic [BASELINE_LOG_W-1:0] baseline_log;
    logic [THRESHOLD_W-1:0] arrival_threshold;
    logic [STUCK_LIMIT_W-1:0] stuck_limit;
    logic [SNAP_LEN_W-1:0] snap_pre;
    logic [SNAP_LEN_W-1:0] snap_post;
    logic [PRESCALE_W-1:0] snap_prescale;
    kgl_channel_cfg_t [CHANNELS-1:0] channel;
  } kgl_lane_cfg_t;

  // Per-block admission and egress configuration
  typedef struct packed {
    logic [TOKEN_RATE_W-1:0] token_rate;
    logic [TOKEN_DEPTH_W-1:0] token_depth;
    logic [RESERVED_W-1:0] reserved;
    logic [CAP_W-1:0] cap;
    logic [WEIGHT_W-1:0] singles_weight;
    logic [WEIGHT_W-1:0] snapshot_weight;
  } kgl_block_share_cfg_t;

  // Run-static coincidence settings
  typedef struct packed {
    logic [COINC_WINDOW_W-1:0] window;
    logic [COINC_DELAY_W-1:0] delay;
    kgl_policy_e policy;
    logic prompt_enable;
    logic delayed_enable;
    logic [ENERGY_W-1:0] energy_low;
    logic [ENERGY_W-1:0] energy_high;
    logic ring_enable;
    logic ring_position;
  } kgl_coinc_cfg_t;

  // Cascade port
  localparam int unsigned CASC_SEQ_W = 16;
  localparam int unsigned CASC_SLACK_W = 8;
  localparam int unsigned CASC_SLACK_MIN = 48;
  localparam int unsigned CASC_SLACK_RESET = 64;
  localparam int unsigned CASC_DIGEST_W = 16;
  localparam int unsigned CASC_GAPS = 4;
  localparam int unsigned CASC_SEND_DEPTH = 16;
  localparam int unsigned CASC_RECEIVE_DEPTH = 16;
  localparam int unsigned CASC_HOLD_DEPTH = 64;
  localparam int unsigned CASC_PROGRESS_PERIOD = 64;
  localparam int unsigned CASC_PEER_IDLE_CYCLES = 256;
  localparam int unsigned CASC_SPLIT_MARGIN = 4;
  localparam logic [15:0] CASC_CRC_POLY = 16'h1021;
  localparam logic [15:0] CASC_CRC_INIT = 16'hFFFF;

  typedef enum logic [3:0] {
    CASC_PACKET_SINGLE   = 4'd1,
    CASC_PACKET_PROGRESS = 4'd2
  } kgl_casc_packet_e;

  // Run-static cascade settings from kgl_ctrl
  typedef struct packed {
    logic enable;
    logic position;
    logic [CASC_SLACK_W-1:0] slack;
    logic [CASC_DIGEST_W-1:0] digest;
  } kgl_casc_cfg_t;

  // Span of time in which the remote stream may be incomplete, both ends included
  typedef struct packed {
    logic valid;
    kgl_time_t first;
    kgl_time_t last;
  } kgl_gap_t;

  // Cascade counter events, one record per cycle
  typedef struct packed {
    logic tx_single;
    logic tx_drop;
    logic rx_single;
    logic rx_late;
    logic rx_error;
    logic [CASC_SEQ_W:0] rx_lost;
  } kgl_casc_events_t;

  typedef struct packed {
    logic split;
    logic peer_idle;
    logic timeout;
  } kgl_casc_status_t;

  // Lane events to the counters, one strobe per instant
  typedef struct packed {
    logic arrival;
    logic hit_opened;
    logic pileup;
    logic drain_loss;
    logic no_time;
    logic dead_time;
    logic tag_error;
    logic [2:0] overrange;
    logic stuck_event;
    logic snapshot_drop;
  } kgl_lane_events_t;


  // Snapshot descriptor from a lane to egress
  localparam int unsigned SNAP_BUFFER_WORDS = 256;
  localparam int unsigned SNAP_ADDR_W = 8;
  typedef struct packed {
    logic [SNAP_ADDR_W-1:0] address;
    logic [SNAP_LEN_W-1:0] length;
    logic [SNAP_LEN_W-1:0] pre;
    logic [39:0] trigger_count;
  } kgl_snap_desc_t;

  // Table access from kgl_ctrl
  localparam int unsigned TABLE_INDEX_W = 12;
  typedef struct packed {
    logic write;
    kgl_table_e table_select;
    logic [BLOCK_W-1:0] block;
    logic [TABLE_INDEX_W-1:0] index;
    logic [31:0] data;
  } kgl_table_req_t;

  // Drop and accept events of the shared units, one record per cycle
  typedef enum logic [2:0] {
    SINGLE_ACCEPTED       = 3'd0,
    SINGLE_ADMISSION_DROP = 3'd1,
    SINGLE_BUFFER_FULL    = 3'd2,
    SINGLE_LATE           = 3'd3,
    SINGLE_INVALID_ENERGY = 3'd4,
    SINGLE_DISABLED       = 3'd5
  } kgl_single_event_e;

  typedef struct packed {
    logic valid;
    logic [BLOCK_W-1:0] block;
    kgl_single_event_e kind;
  } kgl_single_event_t;

  // Coincidence unit counter strobes
  typedef struct packed {
    logic prompt;
    logic delayed;
    logic [1:0] killed;
    logic [1:0] withheld;
    logic window_overflow;
    logic delay_drop;
  } kgl_coinc_events_t;

  // Helpers for modular time
  function automatic logic time_before(input kgl_time_t a, input kgl_time_t b);
    kgl_time_t difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

  function automatic logic count_before(input kgl_count_t a, input kgl_count_t b);
    kgl_count_t difference;
    difference = a - b;
    return difference[SAMPLE_COUNT_W-1];
  endfunction

  // CRC-16 of the cascade, polynomial 0x1021, data taken from its top bit down
  function automatic logic [15:0] casc_crc16_word(input logic [15:0] crc, input logic [31:0] data);
    logic [15:0] next;
    next = crc;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      next = {next[14:0], 1'b0} ^ ((next[15] ^ data[bit_index]) ? CASC_CRC_POLY : 16'h0000);
    end
    return next;
  endfunction

  // Check code of a two-beat cascade packet over the header and bits 47:0 of the last beat
  function automatic logic [15:0] casc_crc16_packet(input logic [63:0] header,
                                                    input logic [47:0] last);
    logic [15:0] next;
    next = CASC_CRC_INIT;
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      next = {next[14:0], 1'b0} ^ ((next[15] ^ header[bit_index]) ? CASC_CRC_POLY : 16'h0000);
    end
    for (int bit_index = 47; bit_index >= 0; bit_index--) begin
      next = {next[14:0], 1'b0} ^ ((next[15] ^ last[bit_index]) ? CASC_CRC_POLY : 16'h0000);
    end
    return next;
  endfunction

endpackage
