// Assertions for kgl_cascade_ring
module kgl_cascade_ring_chk
  import kgl_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input kgl_casc_cfg_t                    cfg,
    input kgl_count_t                       now,
    input logic                             restart,
    input logic                             local_valid,
    input logic                             local_ready,
    input logic                             head_valid,
    input kgl_ring_single_t                 head,
    input logic                             head_pop,
    input logic                             ring_valid,
    input kgl_ring_single_t                 ring_single,
    input logic                             ring_ready,
    input kgl_time_t                        ring_progress,
    input kgl_gap_t         [CASC_GAPS-1:0] gaps,
    input logic                             event_rx_single,
    input logic                             event_rx_late,
    input logic                             timeout,
    input logic             [          6:0] hold_stored_q
);

  localparam int unsigned SETTLE_CYCLES = 24;

  logic             handed;
  logic             last_valid_q;
  kgl_ring_single_t last_q;
  logic             progress_valid_q;
  kgl_time_t        progress_q;
  int unsigned      settle_q;
  logic             enable_q;
  logic             enable_rise;

  assign handed = ring_valid && ring_ready;
  assign enable_rise = cfg.enable && !enable_q;

  // Reference registers: last single handed on and last ring progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q     <= 1'b0;
      progress_valid_q <= 1'b0;
      settle_q         <= 0;
      enable_q         <= 1'b0;
    end else begin
      enable_q <= cfg.enable;
      if (restart) begin
        settle_q         <= 0;
        last_valid_q     <= 1'b0;
        progress_valid_q <= 1'b0;
      end else if (enable_rise) begin
        // The ring progress settles again after ENABLE rises
        settle_q         <= 0;
        progress_valid_q <= 1'b0;
        if (handed) begin
          last_valid_q <= 1'b1;
        end
      end else begin
        if (settle_q < SETTLE_CYCLES) begin
          settle_q <= settle_q + 1;
        end
        if (handed) begin
          last_valid_q <= 1'b1;
        end
        if (settle_q >= SETTLE_CYCLES) begin
          progress_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handed) begin
      last_q <= ring_single;
    end
    progress_q <= ring_progress;
  end

  // Floor of the late test
  // F = 64*(now - 256 - CASC_SLACK) - 1 of the stage 0 cycle. A late drop
  // was decided in the cycle before it, and a remote single handed on in
  // the cycle before it first showed. The slack is taken a cycle late, as
  // stage 0 does, and the first cycles after reset are left out.
  logic      [CASC_SLACK_W-1:0] slack_q;
  logic      [             1:0] floor_age_q;
  kgl_time_t                    floor_now;
  kgl_time_t                    floor_stage1_q;
  kgl_time_t                    floor_late_q;
  kgl_time_t                    floor_decided_q;

  assign floor_now = {now - kgl_count_t'(MERGE_BOUND) - kgl_count_t'(slack_q), FRACTION_W'(0)} -
      1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_age_q <= '0;
    end else if (floor_age_q != '1) begin
      floor_age_q <= floor_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    slack_q        <= cfg.slack;
    floor_stage1_q <= floor_now;
    floor_late_q   <= floor_stage1_q;
    if (!ring_valid) begin
      floor_decided_q <= floor_stage1_q;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || floor_age_q != '1)
      event_rx_late |-> head_valid && !time_before(
      floor_late_q, head.time_stamp
  ))
  else $error("remote single dropped as late above F");

  assert property (@(posedge clk) disable iff (!rst_n || floor_age_q != '1)
      event_rx_single |-> time_before(
      floor_decided_q, ring_single.time_stamp
  ))
  else $error("remote single at or below F handed on");

  // Ring stream handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_valid && !ring_ready |=> ring_valid && $stable(
      ring_single
  ))
  else $error("ring single dropped or changed while stalled");

  // Ring order: strictly later in (time, global block)
  assert property (@(posedge clk) disable iff (!rst_n || restart)
      handed && last_valid_q |-> time_before(
      last_q.time_stamp, ring_single.time_stamp
  ) || (last_q.time_stamp == ring_single.time_stamp && last_q.block < ring_single.block))
  else $error("ring stream went back");

  // Ring progress: below every single handed on, never back
  assert property (@(posedge clk) disable iff (!rst_n) handed |-> time_before(
      ring_progress, ring_single.time_stamp
  ))
  else $error("single at or below the ring progress");

  assert property (@(posedge clk) disable iff (!rst_n || restart || enable_rise)
      progress_valid_q |-> !time_before(
      ring_progress, progress_q
  ))
  else $error("ring progress went back");

  // Receive FIFO pops and events
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid)
  else $error("pop of an empty receive FIFO");

  assert property (@(posedge clk) disable iff (!rst_n)
      event_rx_single |-> head_pop && handed && !event_rx_late)
  else $error("remote single event without its hand-over");

  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop |-> event_rx_single || event_rx_late)
  else $error("receive FIFO pop without an event");

  // Cascade disabled: no remote side and no gaps
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg.enable && !enable_q |-> !head_pop && !timeout && !gaps[0].valid && !gaps[1].valid &&
      !gaps[2].valid && !gaps[3].valid)
  else $error("remote side or gaps with the cascade disabled");

  // Gap entries are spans
  for (genvar index = 0; index < CASC_GAPS; index++) begin : g_gap
    assert property (@(posedge clk) disable iff (!rst_n) gaps[index].valid |-> !time_before(
        gaps[index].last, gaps[index].first
    ))
    else $error("gap entry %0d ends before it starts", index);
  end

  // Hold FIFO occupancy and ready
  assert property (@(posedge clk) disable iff (!rst_n) hold_stored_q <= 7'(CASC_HOLD_DEPTH))
  else $error("hold FIFO over its depth");

  assert property (@(posedge clk) disable iff (!rst_n)
      hold_stored_q == 7'(CASC_HOLD_DEPTH) |-> !local_ready)
  else $error("hold FIFO ready while full");

  // Input rule of the merge: a single offered stays until taken
  assert property (@(posedge clk) disable iff (!rst_n) local_valid && !local_ready |=> local_valid)
  else $error("merge withdrew a single");

  logic unused;
  assign unused = ^{cfg.position, cfg.slack, cfg.digest};

endmodule
