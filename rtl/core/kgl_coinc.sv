// Prompt and delayed coincidence sorter on the ring stream
// Every ring single goes to the prompt window and to the delay unit in the
// same cycle, and the delay unit feeds the delayed window with the originals
// merged with their delayed copies. Both windows decide every pair of the
// ring but report and count only pairs whose A is a block of this chip, and
// under kill all and highest energy they withhold a pair whose span meets a
// gap of the remote stream. A full egress queue stops a window, which stops
// the input and so the ring merge.
module kgl_coinc
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS  = 16,
    localparam int unsigned RING_BLOCKS = 2 * NUM_BLOCKS
) (
    input logic clk,
    input logic rst_n,

    input kgl_coinc_cfg_t ctrl_coinc_cfg,
    input logic [RING_BLOCKS-1:0][RING_BLOCKS-1:0] ctrl_coinc_pair_map,

    // Ring singles, ring progress and the gap table
    input logic casc_coinc_single_valid,
    input kgl_ring_single_t casc_coinc_single,
    output logic coinc_casc_single_ready,
    input kgl_time_t casc_coinc_progress,
    input kgl_gap_t [CASC_GAPS-1:0] casc_coinc_gap,

    // Records to the egress queues
    output logic coinc_egress_prompt_valid,
    output kgl_coinc_t coinc_egress_prompt,
    input logic egress_coinc_prompt_ready,
    output logic coinc_egress_delayed_valid,
    output kgl_coinc_t coinc_egress_delayed,
    input logic egress_coinc_delayed_ready,

    output kgl_coinc_events_t coinc_ctrl_events,
    output logic coinc_ctrl_idle
);

  localparam int unsigned OWED_W = 4;
  localparam int unsigned GAP_QUIET = 3;

  // Settings, registered before they fan out
  kgl_coinc_cfg_t                                    cfg_q;
  logic           [RING_BLOCKS-1:0][RING_BLOCKS-1:0] pair_map_q;
  logic                                              position_q;
  logic                                              gap_enable_q;
  kgl_time_t                                         delay_time_q;
  kgl_time_t                                         window_time_q;
  kgl_time_t                                         double_window_q;
  kgl_time_t                                         delay_plus_window_q;
  kgl_time_t                                         delay_less_window_q;
  kgl_time_t                                         delay_plus_double_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q               <= '0;
      pair_map_q          <= '0;
      position_q          <= 1'b0;
      gap_enable_q        <= 1'b0;
      delay_time_q        <= '0;
      window_time_q       <= '0;
      double_window_q     <= '0;
      delay_plus_window_q <= '0;
      delay_less_window_q <= '0;
      delay_plus_double_q <= '0;
    end else begin
      cfg_q <= ctrl_coinc_cfg;
      pair_map_q <= ctrl_coinc_pair_map;
      position_q <= cfg_q.ring_enable && cfg_q.ring_position;
      gap_enable_q        <= cfg_q.ring_enable &&
          (cfg_q.policy == POLICY_KILL_ALL || cfg_q.policy == POLICY_HIGHEST);
      delay_time_q <= kgl_time_t'({cfg_q.delay, FRACTION_W'(0)});
      window_time_q <= kgl_time_t'(cfg_q.window);
      double_window_q <= kgl_time_t'({cfg_q.window, 1'b0});
      delay_plus_window_q <= delay_time_q + window_time_q;
      delay_less_window_q <= delay_time_q - window_time_q;
      delay_plus_double_q <= delay_time_q + double_window_q;
    end
  end

  // Gap table
  // kgl_cascade forgets a gap on its ring progress, which runs ahead of the
  // decisions here by the window pipelines. Each entry is therefore checked
  // twice: as kgl_cascade shows it now (live), and as a held copy that
  // follows the entry while it only grows and stays frozen once the entry
  // goes or is replaced, until both windows have decided every pair that can
  // meet it. Should a replaced entry go as well while the copy is still
  // frozen, the copy becomes the span covering both, which can only withhold
  // more. With the unit idle no pair is left to decide, so a frozen copy
  // goes at once, which also clears it across a load of the time base.
  localparam int unsigned SPANS = 2 * CASC_GAPS;

  kgl_gap_t  [CASC_GAPS-1:0]                gap_in_q;
  logic      [CASC_GAPS-1:0]                held_valid_q;
  logic      [CASC_GAPS-1:0]                held_frozen_q;
  kgl_time_t [CASC_GAPS-1:0]                held_first_q;
  kgl_time_t [CASC_GAPS-1:0]                held_last_q;
  logic      [CASC_GAPS-1:0][GAP_QUIET-1:0] held_still_q;
  kgl_time_t [CASC_GAPS-1:0]                prompt_expiry_q;
  kgl_time_t [CASC_GAPS-1:0]                delayed_expiry_q;
  logic      [CASC_GAPS-1:0]                expired_q;
  kgl_gap_t  [    SPANS-1:0]                table_span;
  logic      [    SPANS-1:0]                span_valid_q;
  kgl_time_t [    SPANS-1:0]                prompt_first_q;
  kgl_time_t [    SPANS-1:0]                prompt_last_q;
  kgl_time_t [    SPANS-1:0]                shifted_first_q;
  kgl_time_t [    SPANS-1:0]                shifted_last_q;
  kgl_gap_t  [    SPANS-1:0]                prompt_gaps;
  kgl_gap_t  [  2*SPANS-1:0]                delayed_gaps;
  kgl_time_t                                prompt_decided;
  kgl_time_t                                delayed_decided;
  kgl_time_t                                prompt_decided_q;
  kgl_time_t                                delayed_decided_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_in_q <= '0;
    end else begin
      gap_in_q <= casc_coinc_gap;
    end
  end

  for (genvar gap = 0; gap < CASC_GAPS; gap++) begin : g_gap
    logic      follows;
    logic      freezes;
    logic      vanishing;
    logic      joins;
    logic      releases;
    logic      changes;
    kgl_time_t joined_first;
    kgl_time_t joined_last;

    // The copy follows an entry that keeps its start, as the time-out gap
    // does while it grows
    assign follows = gap_in_q[gap].valid && (!held_valid_q[gap] || (!held_frozen_q[gap] &&
        (gap_in_q[gap].first == held_first_q[gap])));
    assign freezes = held_valid_q[gap] && !held_frozen_q[gap] && !follows;
    assign vanishing = gap_in_q[gap].valid && (!casc_coinc_gap[gap].valid ||
        (casc_coinc_gap[gap].first != gap_in_q[gap].first));
    assign joins = held_valid_q[gap] && held_frozen_q[gap] && vanishing && !coinc_ctrl_idle;
    assign releases = held_valid_q[gap] && held_frozen_q[gap] && !joins &&
        (coinc_ctrl_idle || (expired_q[gap] && (held_still_q[gap] == '1)));
    assign changes = follows || joins;

    always_comb begin
      joined_first = held_first_q[gap];
      joined_last  = held_last_q[gap];
      if (time_before(gap_in_q[gap].first, held_first_q[gap])) begin
        joined_first = gap_in_q[gap].first;
      end
      if (time_before(held_last_q[gap], gap_in_q[gap].last)) begin
        joined_last = gap_in_q[gap].last;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_valid_q[gap]  <= 1'b0;
        held_frozen_q[gap] <= 1'b0;
        held_still_q[gap]  <= '0;
      end else begin
        held_still_q[gap] <= {held_still_q[gap][GAP_QUIET-2:0], !changes};
        if (releases) begin
          held_valid_q[gap]  <= 1'b0;
          held_frozen_q[gap] <= 1'b0;
        end else if (follows) begin
          held_valid_q[gap] <= 1'b1;
        end else if (freezes) begin
          held_frozen_q[gap] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (follows) begin
        held_first_q[gap] <= gap_in_q[gap].first;
        held_last_q[gap]  <= gap_in_q[gap].last;
      end else if (joins) begin
        held_first_q[gap] <= joined_first;
        held_last_q[gap]  <= joined_last;
      end
    end

    // A prompt pair that meets the gap has its later time at most twice the
    // window above the end, and a delayed one at most that above the end
    // shifted by the delay. The release waits until the copy has stood still
    // long enough for these sums to be its own.
    always_ff @(posedge clk) begin
      prompt_expiry_q[gap] <= held_last_q[gap] + double_window_q;
      delayed_expiry_q[gap] <= held_last_q[gap] + delay_plus_double_q;
      expired_q[gap] <= !time_before(
          prompt_decided_q, prompt_expiry_q[gap]
      ) && !time_before(
          delayed_decided_q, delayed_expiry_q[gap]
      );
    end

    assign table_span[gap] = gap_in_q[gap];
    assign table_span[CASC_GAPS+gap] = '{
            valid: held_valid_q[gap],
            first: held_first_q[gap],
            last: held_last_q[gap]
        };
  end

  // Spans widened by the window, and shifted by the delay for the copies
  for (genvar span = 0; span < SPANS; span++) begin : g_span
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        span_valid_q[span] <= 1'b0;
      end else begin
        span_valid_q[span] <= table_span[span].valid;
      end
    end

    always_ff @(posedge clk) begin
      prompt_first_q[span]  <= table_span[span].first - window_time_q;
      prompt_last_q[span]   <= table_span[span].last + window_time_q;
      shifted_first_q[span] <= table_span[span].first + delay_less_window_q;
      shifted_last_q[span]  <= table_span[span].last + delay_plus_window_q;
    end

    assign prompt_gaps[span] = '{
            valid: span_valid_q[span],
            first: prompt_first_q[span],
            last: prompt_last_q[span]
        };
    assign delayed_gaps[span] = prompt_gaps[span];
    assign delayed_gaps[SPANS+span] = '{
            valid: span_valid_q[span],
            first: shifted_first_q[span],
            last: shifted_last_q[span]
        };
  end

  always_ff @(posedge clk) begin
    prompt_decided_q  <= prompt_decided;
    delayed_decided_q <= delayed_decided;
  end

  // Input split, both sides take the single in the same cycle
  logic prompt_in_ready;
  logic delay_in_ready;
  logic split_valid;

  assign coinc_casc_single_ready = prompt_in_ready && delay_in_ready;
  assign split_valid = casc_coinc_single_valid && coinc_casc_single_ready;

  // Prompt window
  logic prompt_killed;
  logic prompt_withheld;
  logic prompt_overflow;
  logic prompt_idle;

  kgl_coinc_window #(
      .NUM_BLOCKS  (RING_BLOCKS),
      .LOCAL_BLOCKS(NUM_BLOCKS),
      .GAP_SPANS   (SPANS),
      .DELAYED     (1'b0)
  ) u_prompt (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (cfg_q.prompt_enable),
      .policy          (cfg_q.policy),
      .window          (cfg_q.window),
      .energy_low      (cfg_q.energy_low),
      .energy_high     (cfg_q.energy_high),
      .pair_map        (pair_map_q),
      .position        (position_q),
      .gap_enable      (gap_enable_q),
      .gaps            (prompt_gaps),
      .in_valid        (split_valid),
      .in_ready        (prompt_in_ready),
      .in_single       (casc_coinc_single),
      .in_copy         (1'b0),
      .in_time         (casc_coinc_single.time_stamp),
      .in_progress     (casc_coinc_progress),
      .out_valid       (coinc_egress_prompt_valid),
      .out_ready       (egress_coinc_prompt_ready),
      .out_record      (coinc_egress_prompt),
      .event_killed    (prompt_killed),
      .event_withheld  (prompt_withheld),
      .event_overflow  (prompt_overflow),
      .decided_progress(prompt_decided),
      .idle            (prompt_idle)
  );

  // Delay line and delayed window
  logic             delayed_valid;
  logic             delayed_ready;
  kgl_ring_single_t delayed_single;
  logic             delayed_copy;
  kgl_time_t        delayed_time;
  kgl_time_t        delayed_progress;
  logic             delay_drop;
  logic             delay_idle;
  logic             delayed_killed;
  logic             delayed_withheld;
  logic             delayed_overflow;
  logic             delayed_idle;

  kgl_coinc_delay #(
      .LOCAL_BLOCKS(NUM_BLOCKS)
  ) u_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (cfg_q.delayed_enable),
      .delay_time  (delay_time_q),
      .position    (position_q),
      .in_valid    (split_valid),
      .in_ready    (delay_in_ready),
      .in_single   (casc_coinc_single),
      .in_progress (casc_coinc_progress),
      .out_valid   (delayed_valid),
      .out_ready   (delayed_ready),
      .out_single  (delayed_single),
      .out_copy    (delayed_copy),
      .out_time    (delayed_time),
      .out_progress(delayed_progress),
      .event_drop  (delay_drop),
      .idle        (delay_idle)
  );

  kgl_coinc_window #(
      .NUM_BLOCKS  (RING_BLOCKS),
      .LOCAL_BLOCKS(NUM_BLOCKS),
      .GAP_SPANS   (2 * SPANS),
      .DELAYED     (1'b1)
  ) u_delayed (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (cfg_q.delayed_enable),
      .policy          (cfg_q.policy),
      .window          (cfg_q.window),
      .energy_low      (cfg_q.energy_low),
      .energy_high     (cfg_q.energy_high),
      .pair_map        (pair_map_q),
      .position        (position_q),
      .gap_enable      (gap_enable_q),
      .gaps            (delayed_gaps),
      .in_valid        (delayed_valid),
      .in_ready        (delayed_ready),
      .in_single       (delayed_single),
      .in_copy         (delayed_copy),
      .in_time         (delayed_time),
      .in_progress     (delayed_progress),
      .out_valid       (coinc_egress_delayed_valid),
      .out_ready       (egress_coinc_delayed_ready),
      .out_record      (coinc_egress_delayed),
      .event_killed    (delayed_killed),
      .event_withheld  (delayed_withheld),
      .event_overflow  (delayed_overflow),
      .decided_progress(delayed_decided),
      .idle            (delayed_idle)
  );

  // Counter strobes
  // The event record has one overflow bit for both windows. When both
  // overflow in one cycle the second is owed and sent in a later cycle.
  logic [OWED_W-1:0] owed_q;
  logic              overflow_now;

  assign overflow_now = prompt_overflow || delayed_overflow || (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(prompt_overflow) + OWED_W'(delayed_overflow) -
          OWED_W'(overflow_now);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coinc_ctrl_events <= '0;
    end else begin
      coinc_ctrl_events.prompt          <= coinc_egress_prompt_valid && egress_coinc_prompt_ready;
      coinc_ctrl_events.delayed         <= coinc_egress_delayed_valid && egress_coinc_delayed_ready;
      coinc_ctrl_events.killed          <= 2'(prompt_killed) + 2'(delayed_killed);
      coinc_ctrl_events.withheld        <= 2'(prompt_withheld) + 2'(delayed_withheld);
      coinc_ctrl_events.window_overflow <= overflow_now;
      coinc_ctrl_events.delay_drop      <= delay_drop;
    end
  end

  // Idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coinc_ctrl_idle <= 1'b1;
    end else begin
      coinc_ctrl_idle <= prompt_idle && delay_idle && delayed_idle && (owed_q == '0);
    end
  end

endmodule
