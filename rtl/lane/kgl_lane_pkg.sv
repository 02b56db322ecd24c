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
  // reaches the lane. A drain that starts after step n applies two cycles
  // before channel 0 of instant n + 33 reaches the lane, and a drain taken
  // without a lock applies after the same 32 instants counted in cycles.
  localparam int unsigned BLOCK_STAGE = 21;
  localparam int unsigned DRAIN_STEP_DELAY = INSTANT_CYCLES * (DRAIN_INSTANTS + 1) - BLOCK_STAGE - 3;
  localparam int unsigned DRAIN_TIMED_DELAY = INSTANT_CYCLES * DRAIN_INSTANTS - 1;
  localparam int unsigned TIMER_W = 7;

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

endpackage
