// Lane-internal token, history RAM layout and window limits
package kgl_lane_pkg;
  import kgl_pkg::*;

  // Instant numbering carried by every sample
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned AGE_W = 6;
  localparam int unsigned TS_RING_DEPTH = 8;
  localparam int unsigned TS_RING_W = 3;

  // History RAM: four regions of 32 instants, one word per instant
  localparam int unsigned HIST_DEPTH = 128;
  localparam int unsigned HIST_ADDR_W = 7;
  localparam int unsigned REGION_W = 2;
  localparam int unsigned OFFSET_W = 5;
  localparam logic [REGION_W-1:0] REGION_X = 2'd0;
  localparam logic [REGION_W-1:0] REGION_Y1 = 2'd1;
  localparam logic [REGION_W-1:0] REGION_Y = 2'd2;

  // Legal window ranges after the clamp at apply
  localparam int unsigned WINDOW_MIN = 2;
  localparam int unsigned WINDOW_MAX = 32;
  localparam int unsigned CFT_DELAY_MIN = 1;
  localparam int unsigned CFT_DELAY_MAX = 8;

  // Derived lengths in instants
  localparam int unsigned SPAN_W = 7;
  localparam int unsigned LENGTH_W = 8;

  // The block step of instant n is in cycle 21 after its channel-0 sample
  // reaches the lane, and a marker from the port reaches the block stage 18
  // cycles after it was on the port.
  localparam int unsigned BLOCK_STAGE = 21;
  localparam int unsigned MARKER_STAGE = BLOCK_STAGE - 3;

  // A commit taken at the block step of instant n is acknowledged in the
  // next cycle, and the controller takes it at the end of that cycle. The
  // first channel 3 on the port after that belongs to instant n + 5, so that
  // instant decides the commit.
  localparam int unsigned COMMIT_DECIDE_STEPS = (BLOCK_STAGE + 2) / INSTANT_CYCLES;
  localparam int unsigned COMMIT_WAIT_W = 3;

  // A drain that starts at step n applies two cycles before channel 0 of
  // instant n + 32 reaches the lane, or of n + 33 when it starts after the
  // last busy instant n.
  localparam int unsigned DRAIN_NOW_DELAY = INSTANT_CYCLES * DRAIN_INSTANTS - BLOCK_STAGE - 3;
  localparam int unsigned DRAIN_NEXT_DELAY = DRAIN_NOW_DELAY + INSTANT_CYCLES;
  localparam int unsigned TIMER_W = 7;

  // A drain without a lock counts time base steps
  localparam int unsigned TICK_COUNT_W = 6;
  localparam int unsigned TICK_SINCE_W = 3;

  // Dead time strobes still owed, and the dead time of a drain by the time
  // base less its steps of the run, which lies within one drain
  localparam int unsigned OWED_W = 6;
  localparam int unsigned BALANCE_W = 7;

  typedef enum logic [2:0] {
    TOKEN_NONE    = 3'd0,
    TOKEN_SAMPLE  = 3'd1,
    TOKEN_ERROR   = 3'd2,
    TOKEN_UNLOCK  = 3'd3,
    TOKEN_DISABLE = 3'd4
  } kgl_token_kind_e;

  // One sample, or a lock marker, moving down the lane
  typedef struct packed {
    kgl_token_kind_e kind;
    logic [CHANNEL_W-1:0] channel;
    logic epoch;
    logic [AGE_W-1:0] age;
    logic [SEQ_W-1:0] seq;
    logic run;
    logic overrange;
    logic stuck;
  } kgl_lane_token_t;

  function automatic logic [WINDOW_W-1:0] window_clamp(input logic [WINDOW_W-1:0] value);
    if (value < WINDOW_W'(WINDOW_MIN)) begin
      return WINDOW_W'(WINDOW_MIN);
    end
    if (value > WINDOW_W'(WINDOW_MAX)) begin
      return WINDOW_W'(WINDOW_MAX);
    end
    return value;
  endfunction

  function automatic logic [CFT_DELAY_W-1:0] delay_clamp(input logic [CFT_DELAY_W-1:0] value);
    if (value < CFT_DELAY_W'(CFT_DELAY_MIN)) begin
      return CFT_DELAY_W'(CFT_DELAY_MIN);
    end
    if (value > CFT_DELAY_W'(CFT_DELAY_MAX)) begin
      return CFT_DELAY_W'(CFT_DELAY_MAX);
    end
    return value;
  endfunction

  // m: m1, or m1 + m2 in double mode
  function automatic logic [SPAN_W-1:0] mwd_span(
      input logic [WINDOW_W-1:0] m1, input logic [WINDOW_W-1:0] m2, input logic double_mwd);
    logic [SPAN_W-1:0] span;
    span = SPAN_W'(window_clamp(m1));
    if (double_mwd) begin
      span = span + SPAN_W'(window_clamp(m2));
    end
    return span;
  endfunction

  function automatic logic token_marker(input kgl_token_kind_e kind);
    return (kind == TOKEN_ERROR) || (kind == TOKEN_UNLOCK) || (kind == TOKEN_DISABLE);
  endfunction

endpackage
