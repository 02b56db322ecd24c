// kgl_cascade_ring under free local and remote streams that keep the contracts of their sources
module kgl_cascade_ring_top
  import kgl_pkg::*;
#(
    // 0 checks the ring stream order and the ring progress, 1 the late test
    parameter int unsigned CHECK = 0,
    // Every time is the time of F at reset plus an offset of up to 8
    // samples either way and steps of up to 4 samples, which keeps the
    // solver on small differences while the compares stay 54 bits wide
    parameter int unsigned OFFSET_W = 10,
    parameter int unsigned STEP_W = 8,
    // The count starts so that F crosses the wrap of the time a few samples
    // into the proof
    parameter int unsigned SLACK = CASC_SLACK_MIN,
    parameter kgl_count_t START_COUNT = kgl_count_t'(MERGE_BOUND + SLACK - 8)
) (
    input logic clk,

    // Run-static settings, taken during reset
    input logic enable_in,
    input logic position_in,

    // Time base and stalls
    input logic now_step,
    input logic ring_ready,

    // Local stream and merge progress, as steps from the last value
    input logic              local_offer,
    input logic [STEP_W-1:0] local_step,
    input logic [       3:0] local_block_in,
    input logic [STEP_W-1:0] progress_step,

    // Remote stream, remote progress and receive side gaps
    input logic              remote_offer,
    input logic [STEP_W-1:0] remote_step,
    input logic [       3:0] remote_block_in,
    input logic              remote_progress_offer,
    input logic [STEP_W-1:0] remote_progress_step,
    input logic              gap_offer,
    input logic [STEP_W-1:0] gap_step,

    // Start values around F, taken during reset
    input logic signed [OFFSET_W-1:0] local_offset,
    input logic signed [OFFSET_W-1:0] progress_offset,
    input logic signed [OFFSET_W-1:0] remote_offset,
    input logic signed [OFFSET_W-1:0] remote_progress_offset
);

  localparam int unsigned NUM_BLOCKS = 16;
  localparam int unsigned REMOTE_DEPTH = 2;
  // The receive side shows its first head, Pr or gap six cycles after reset
  // at the earliest. We let it start in the third, where F is already set.
  localparam int unsigned REMOTE_START = 2;
  // The ring progress is a bound from the fifth cycle after reset on. Before
  // it the output shows reset values of the stage registers.
  localparam int unsigned TRACK_START = 5;

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

  logic [4:0] cycle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Settings and time base
  kgl_casc_cfg_t  cfg_q;
  kgl_coinc_cfg_t coinc_cfg;
  kgl_count_t     now_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q.enable   <= enable_in;
      cfg_q.position <= position_in;
      cfg_q.slack    <= CASC_SLACK_W'(SLACK);
      cfg_q.digest   <= '0;
      now_q          <= START_COUNT;
    end else begin
      now_q <= now_q + kgl_count_t'(now_step);
    end
  end

  assign coinc_cfg = '0;

  // Start time, one unit above the F of the reset cycle
  kgl_time_t start_time;

  assign start_time = {START_COUNT - kgl_count_t'(MERGE_BOUND + SLACK), FRACTION_W'(0)};

  function automatic kgl_time_t offset_time(input kgl_time_t base,
                                            input logic signed [OFFSET_W-1:0] offset);
    return base + kgl_time_t'(signed'(offset));
  endfunction

  function automatic logic key_after(input kgl_ring_single_t a, input kgl_ring_single_t b);
    return time_before(b.time_stamp, a.time_stamp) ||
        (a.time_stamp == b.time_stamp && a.block > b.block);
  endfunction

  // Local stream
  // Singles come in ring order, and P stays below the single on offer and
  // never decreases, as kgl_merge gives them. The first single follows the
  // start value of the last time.
  logic             local_valid_q;
  kgl_ring_single_t local_single_q;
  logic             local_last_valid_q;
  kgl_ring_single_t local_last_q;
  kgl_time_t        progress_q;
  kgl_time_t        progress_next;
  logic             local_ready;
  logic             local_load;
  kgl_ring_single_t local_new;
  logic             local_valid_next;
  kgl_ring_single_t local_single_next;

  always_comb begin
    local_new = '0;
    local_new.time_stamp = local_last_q.time_stamp + kgl_time_t'(local_step);
    local_new.block      = RING_BLOCK_W'(local_block_in) +
        (cfg_q.position ? RING_BLOCK_W'(NUM_BLOCKS) : RING_BLOCK_W'(0));
    local_new.crystal = CRYSTAL_W'(local_block_in);
  end

  assign local_load = running && cycle_q >= 5'd1 && local_offer && (!local_valid_q || local_ready);
  assign local_valid_next = local_load || (local_valid_q && !local_ready);
  assign local_single_next = local_load ? local_new : local_single_q;
  assign progress_next = progress_q + kgl_time_t'(progress_step);

  always_comb begin
    if (local_load) begin
      assume (!local_last_valid_q || key_after(local_new, local_last_q));
    end
    if (rst_n) begin
      assume (!local_valid_next || time_before(progress_next, local_single_next.time_stamp));
    end else begin
      assume (time_before(offset_time(start_time, progress_offset),
                          offset_time(start_time, local_offset)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_valid_q           <= 1'b0;
      local_last_valid_q      <= 1'b0;
      local_last_q            <= '0;
      local_last_q.time_stamp <= offset_time(start_time, local_offset);
      progress_q              <= offset_time(start_time, progress_offset);
    end else begin
      local_valid_q <= local_valid_next;
      progress_q    <= progress_next;
      if (local_load) begin
        local_last_valid_q <= 1'b1;
        local_last_q       <= local_new;
      end
    end
    local_single_q <= local_single_next;
  end

  // Remote stream
  // A FIFO of two singles in the peer's ring order. A single written after
  // Pr is above it, and Pr never decreases. A single and Pr written in one
  // cycle show together, which is the order the receive side keeps.
  logic             [REMOTE_DEPTH-1:0] remote_used_q;
  kgl_ring_single_t [REMOTE_DEPTH-1:0] remote_entry_q;
  logic                                remote_last_valid_q;
  kgl_ring_single_t                    remote_last_q;
  logic                                remote_progress_valid_q;
  kgl_time_t                           remote_progress_q;
  kgl_time_t                           remote_progress_next;
  kgl_time_t                           stream_bound_q;
  logic                                gap_valid_q;
  kgl_time_t                           gap_first_q;
  kgl_time_t                           gap_last_q;
  logic                                head_pop;
  logic                                remote_pop;
  logic                                remote_write;
  logic                                remote_progress_write;
  kgl_ring_single_t                    remote_new;
  logic             [REMOTE_DEPTH-1:0] remote_used_after_pop;
  kgl_ring_single_t [REMOTE_DEPTH-1:0] remote_entry_after_pop;

  always_comb begin
    remote_new = '0;
    remote_new.time_stamp = remote_last_q.time_stamp + kgl_time_t'(remote_step);
    remote_new.block      = RING_BLOCK_W'(remote_block_in) +
        (cfg_q.position ? RING_BLOCK_W'(0) : RING_BLOCK_W'(NUM_BLOCKS));
    remote_new.crystal = CRYSTAL_W'(remote_block_in);
  end

  assign remote_pop = head_pop && remote_used_q[0];
  assign remote_used_after_pop = remote_pop ? {1'b0, remote_used_q[REMOTE_DEPTH-1:1]} :
      remote_used_q;
  assign remote_entry_after_pop = remote_pop ? {remote_entry_q[REMOTE_DEPTH-1],
      remote_entry_q[REMOTE_DEPTH-1:1]} : remote_entry_q;
  assign remote_write = running && cycle_q >= 5'(REMOTE_START) && cfg_q.enable &&
      remote_offer && !remote_used_after_pop[REMOTE_DEPTH-1];
  assign remote_progress_write = running && cycle_q >= 5'(REMOTE_START) && cfg_q.enable &&
      remote_progress_offer;
  assign remote_progress_next = remote_progress_q + kgl_time_t'(remote_progress_step);

  always_comb begin
    if (remote_write) begin
      assume (!remote_last_valid_q || key_after(remote_new, remote_last_q));
      assume (!remote_progress_valid_q || time_before(remote_progress_q, remote_new.time_stamp));
    end
    if (gap_offer) begin
      assume (running && cycle_q >= 5'(REMOTE_START));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remote_used_q            <= '0;
      remote_last_valid_q      <= 1'b0;
      remote_last_q            <= '0;
      remote_last_q.time_stamp <= offset_time(start_time, remote_offset);
      remote_progress_valid_q  <= 1'b0;
      remote_progress_q        <= offset_time(start_time, remote_progress_offset);
      stream_bound_q           <= {START_COUNT - kgl_count_t'(MERGE_BOUND), FRACTION_W'(0)};
      gap_valid_q              <= 1'b0;
    end else begin
      remote_used_q  <= remote_used_after_pop;
      remote_entry_q <= remote_entry_after_pop;
      if (remote_write) begin
        for (int index = 0; index < REMOTE_DEPTH; index++) begin
          if (!remote_used_after_pop[index] && (index == 0 || remote_used_after_pop[index-1])) begin
            remote_used_q[index]  <= 1'b1;
            remote_entry_q[index] <= remote_new;
          end
        end
        remote_last_valid_q <= 1'b1;
        remote_last_q       <= remote_new;
      end
      if (remote_progress_write) begin
        remote_progress_valid_q <= 1'b1;
        remote_progress_q       <= remote_progress_next;
      end

      // S, the later of the last single and Pr + 1
      if (remote_write && remote_progress_write) begin
        stream_bound_q <= time_before(remote_new.time_stamp, remote_progress_next + 1'b1) ?
            remote_progress_next + 1'b1 : remote_new.time_stamp;
      end else if (remote_write) begin
        stream_bound_q <= time_before(remote_new.time_stamp, stream_bound_q) ? stream_bound_q :
            remote_new.time_stamp;
      end else if (remote_progress_write) begin
        stream_bound_q <= time_before(remote_progress_next + 1'b1, stream_bound_q) ?
            stream_bound_q : remote_progress_next + 1'b1;
      end

      // Lost-run gaps, one cycle each
      gap_valid_q <= gap_offer && cfg_q.enable;
      gap_first_q <= stream_bound_q;
      gap_last_q  <= stream_bound_q + kgl_time_t'(gap_step);
    end
  end

  // Unit under proof
  logic                             ring_valid;
  kgl_ring_single_t                 ring_single;
  kgl_time_t                        ring_progress;
  kgl_gap_t         [CASC_GAPS-1:0] gaps;
  logic                             event_rx_single;
  logic                             event_rx_late;
  logic                             timeout;
  logic                             idle;

  kgl_cascade_ring #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_ring (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg_q),
      .coinc_cfg            (coinc_cfg),
      .now                  (now_q),
      .restart              (1'b0),
      .local_valid          (local_valid_q),
      .local_single         (local_single_q),
      .local_ready          (local_ready),
      .local_progress       (progress_q),
      .head_valid           (remote_used_q[0]),
      .head                 (remote_entry_q[0]),
      .head_pop             (head_pop),
      .remote_progress_valid(remote_progress_valid_q),
      .remote_progress      (remote_progress_q),
      .stream_bound         (stream_bound_q),
      .gap_valid            (gap_valid_q),
      .gap_first            (gap_first_q),
      .gap_last             (gap_last_q),
      .ring_valid           (ring_valid),
      .ring_single          (ring_single),
      .ring_ready           (ring_ready),
      .ring_progress        (ring_progress),
      .gaps                 (gaps),
      .event_rx_single      (event_rx_single),
      .event_rx_late        (event_rx_late),
      .timeout              (timeout),
      .idle                 (idle)
  );

  // Observers
  logic             handed;
  logic             remote_handed;
  logic             out_last_valid_q;
  kgl_ring_single_t out_last_q;
  logic             progress_seen_q;
  kgl_time_t        progress_high_q;
  kgl_time_t        floor_now;
  kgl_time_t        floor_stage1_q;
  kgl_time_t        floor_late_q;
  kgl_time_t        floor_decided_q;

  assign handed = ring_valid && ring_ready;
  assign remote_handed = handed && (ring_single.block[RING_BLOCK_W-2] != cfg_q.position);

  // F = 64*(now - 256 - CASC_SLACK) - 1, seen by stage 1 one cycle later.
  // A late drop was decided in the cycle before it, and a handed single in
  // the cycle before it first showed.
  assign floor_now = {now_q - kgl_count_t'(MERGE_BOUND) - kgl_count_t'(cfg_q.slack),
                      FRACTION_W'(0)} - 1'b1;

  always_ff @(posedge clk) begin
    floor_stage1_q <= floor_now;
    floor_late_q   <= floor_stage1_q;
    if (!ring_valid) begin
      floor_decided_q <= floor_stage1_q;
    end
    if (!rst_n) begin
      out_last_valid_q <= 1'b0;
      progress_seen_q  <= 1'b0;
    end else begin
      if (handed) begin
        out_last_valid_q <= 1'b1;
        out_last_q       <= ring_single;
      end
      if (cycle_q >= 5'(TRACK_START)) begin
        progress_seen_q <= 1'b1;
        if (!progress_seen_q || time_before(progress_high_q, ring_progress)) begin
          progress_high_q <= ring_progress;
        end
      end
    end
  end

  if (CHECK == 0) begin : g_order
    // The ring stream rises strictly in (time, global block)
    a_order :
    assert property (@(posedge clk) !rst_n || !handed || !out_last_valid_q || key_after(
        ring_single, out_last_q
    ));

    // No single at or below a ring progress handed over, this cycle's included
    a_above_progress :
    assert property (@(posedge clk) !rst_n || !handed || cycle_q < 5'(TRACK_START) || time_before(
        ring_progress, ring_single.time_stamp
    ));
    a_above_progress_before :
    assert property (@(posedge clk) !rst_n || !handed || !progress_seen_q || time_before(
        progress_high_q, ring_single.time_stamp
    ));
  end else begin : g_late
    // Late only at or below the F of the stage 0 cycle the decision used
    a_late_at_floor :
    assert property (@(posedge clk) !rst_n || !event_rx_late || !time_before(
        floor_late_q, remote_entry_q[0].time_stamp
    ));

    // A remote single at or below that F never goes on
    a_handed_above_floor :
    assert property (@(posedge clk) !rst_n || !remote_handed || time_before(
        floor_decided_q, ring_single.time_stamp
    ));
  end

  logic unused_outputs;
  assign unused_outputs = ^{gaps, event_rx_single, timeout, idle};

endmodule
