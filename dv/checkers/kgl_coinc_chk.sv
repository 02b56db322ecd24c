// Assertions for kgl_coinc
module kgl_coinc_chk
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS  = 16,
    localparam int unsigned RING_BLOCKS = 2 * NUM_BLOCKS
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input kgl_coinc_cfg_t                                       ctrl_coinc_cfg,
    input logic              [RING_BLOCKS-1:0][RING_BLOCKS-1:0] ctrl_coinc_pair_map,
    input logic                                                 casc_coinc_single_valid,
    input kgl_ring_single_t                                     casc_coinc_single,
    input logic                                                 coinc_casc_single_ready,
    input kgl_time_t                                            casc_coinc_progress,
    input kgl_gap_t          [  CASC_GAPS-1:0]                  casc_coinc_gap,
    input logic                                                 coinc_egress_prompt_valid,
    input kgl_coinc_t                                           coinc_egress_prompt,
    input logic                                                 egress_coinc_prompt_ready,
    input logic                                                 coinc_egress_delayed_valid,
    input kgl_coinc_t                                           coinc_egress_delayed,
    input logic                                                 egress_coinc_delayed_ready,
    input kgl_coinc_events_t                                    coinc_ctrl_events,
    input logic                                                 coinc_ctrl_idle,

    // Window internals: registered settings, and every single that enters
    // a window array, prompt first
    input kgl_coinc_cfg_t                                      cfg,
    input logic             [RING_BLOCKS-1:0][RING_BLOCKS-1:0] pair_map,
    input logic             [            1:0]                  window_enter,
    input kgl_ring_single_t [            1:0]                  window_enter_single,
    input logic             [            1:0]                  window_enter_copy,
    input kgl_time_t        [            1:0]                  window_enter_time,
    input logic             [            1:0]                  window_idle,
    input logic             [            1:0]                  window_report,
    input logic             [            1:0]                  window_report_ready,
    input kgl_coinc_t       [            1:0]                  window_report_record,
    input logic             [            1:0]                  window_withheld,
    input kgl_time_t        [            1:0]                  window_decided,

    // Delay unit internals: its merged stream, drop strobe, idle and delay
    input logic             delay_valid,
    input logic             delay_ready,
    input kgl_ring_single_t delay_single,
    input logic             delay_copy,
    input kgl_time_t        delay_stream_time,
    input logic             delay_drop,
    input logic             delay_idle,
    input kgl_time_t        delay_offset
);

  logic position;
  logic gap_rule;

  assign position = cfg.ring_enable && cfg.ring_position;
  assign gap_rule = cfg.ring_enable &&
      (cfg.policy == POLICY_KILL_ALL || cfg.policy == POLICY_HIGHEST);

  function automatic logic owned(input logic [RING_BLOCK_W-1:0] block);
    return (32'(block) >= NUM_BLOCKS) == position;
  endfunction

  kgl_time_t              delay_time;
  logic        [DT_W-1:0] window;
  logic        [DT_W-1:0] prompt_difference;
  logic        [DT_W-1:0] delayed_difference;
  logic signed [DT_W-1:0] delayed_signed;
  kgl_time_t              copy_time;
  kgl_time_t              delayed_later;
  logic                   prompt_sent;
  logic                   delayed_sent;
  logic                   prompt_seen_q;
  kgl_time_t              prompt_last_q;
  logic                   delayed_seen_q;
  kgl_time_t              delayed_last_q;

  assign delay_time = kgl_time_t'({ctrl_coinc_cfg.delay, FRACTION_W'(0)});
  assign window = DT_W'(ctrl_coinc_cfg.window);
  assign prompt_sent = coinc_egress_prompt_valid && egress_coinc_prompt_ready;
  assign delayed_sent = coinc_egress_delayed_valid && egress_coinc_delayed_ready;

  assign prompt_difference = coinc_egress_prompt.single_b.time_stamp[DT_W-1:0] -
      coinc_egress_prompt.single_a.time_stamp[DT_W-1:0];
  assign copy_time = coinc_egress_delayed.single_a.time_stamp + delay_time;
  assign delayed_difference = coinc_egress_delayed.single_b.time_stamp[DT_W-1:0] -
      copy_time[DT_W-1:0];
  assign delayed_signed = coinc_egress_delayed.time_difference;
  assign delayed_later = time_before(
      copy_time, coinc_egress_delayed.single_b.time_stamp
  ) ? coinc_egress_delayed.single_b.time_stamp : copy_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prompt_seen_q  <= 1'b0;
      prompt_last_q  <= '0;
      delayed_seen_q <= 1'b0;
      delayed_last_q <= '0;
    end else begin
      if (prompt_sent) begin
        prompt_seen_q <= 1'b1;
        prompt_last_q <= coinc_egress_prompt.single_b.time_stamp;
      end
      if (delayed_sent) begin
        delayed_seen_q <= 1'b1;
        delayed_last_q <= delayed_later;
      end
      if (coinc_ctrl_idle) begin
        prompt_seen_q  <= 1'b0;
        delayed_seen_q <= 1'b0;
      end
    end
  end

  // Handshakes
  a_prompt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_prompt_valid && !egress_coinc_prompt_ready |=> coinc_egress_prompt_valid);
  a_prompt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_prompt_valid && !egress_coinc_prompt_ready |=> $stable(
      coinc_egress_prompt
  ));
  a_delayed_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_delayed_valid && !egress_coinc_delayed_ready |=> coinc_egress_delayed_valid);
  a_delayed_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_delayed_valid && !egress_coinc_delayed_ready |=>
      $stable(
      coinc_egress_delayed
  ));

  // Prompt records
  a_prompt_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_prompt_valid |-> !coinc_egress_prompt.delayed &&
      coinc_egress_prompt.single_a.block != coinc_egress_prompt.single_b.block &&
      owned(
      coinc_egress_prompt.single_a.block
  ));
  a_prompt_difference :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_prompt_valid |-> coinc_egress_prompt.time_difference == prompt_difference &&
      prompt_difference <= window);
  a_prompt_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prompt_sent && prompt_seen_q |->
      !time_before(
      coinc_egress_prompt.single_b.time_stamp, prompt_last_q
  ));

  // Prompt records in merged order of B, then of A, so no pair comes twice
  kgl_time_t prompt_last_a_q;
  logic [RING_BLOCK_W-1:0] prompt_last_block_a_q;
  logic [RING_BLOCK_W-1:0] prompt_last_block_b_q;
  logic prompt_b_after;
  logic prompt_b_same;
  logic prompt_a_after;

  always_ff @(posedge clk) begin
    if (prompt_sent) begin
      prompt_last_a_q       <= coinc_egress_prompt.single_a.time_stamp;
      prompt_last_block_a_q <= coinc_egress_prompt.single_a.block;
      prompt_last_block_b_q <= coinc_egress_prompt.single_b.block;
    end
  end

  assign prompt_b_same = (coinc_egress_prompt.single_b.time_stamp == prompt_last_q) &&
      (coinc_egress_prompt.single_b.block == prompt_last_block_b_q);
  assign prompt_b_after = time_before(
      prompt_last_q, coinc_egress_prompt.single_b.time_stamp
  ) || ((coinc_egress_prompt.single_b.time_stamp == prompt_last_q) &&
        (coinc_egress_prompt.single_b.block > prompt_last_block_b_q));
  assign prompt_a_after = time_before(
      prompt_last_a_q, coinc_egress_prompt.single_a.time_stamp
  ) || ((coinc_egress_prompt.single_a.time_stamp == prompt_last_a_q) &&
        (coinc_egress_prompt.single_a.block > prompt_last_block_a_q));

  a_prompt_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      prompt_sent && prompt_seen_q |-> prompt_b_after || (prompt_b_same && prompt_a_after));

  // Delayed records
  a_delayed_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_delayed_valid |-> coinc_egress_delayed.delayed &&
      coinc_egress_delayed.single_a.block < coinc_egress_delayed.single_b.block &&
      owned(
      coinc_egress_delayed.single_a.block
  ));
  a_delayed_difference :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_egress_delayed_valid |-> coinc_egress_delayed.time_difference == delayed_difference &&
      delayed_signed <= $signed(
      window
  ) && delayed_signed >= -$signed(
      window
  ));
  a_delayed_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      delayed_sent && delayed_seen_q |-> !time_before(
      delayed_later, delayed_last_q
  ));

  // Policy of each window against the singles that entered its array
  // Every single that enters is kept in a history with its partners so far
  // and its highest-energy partner, the earlier one winning a tie. A record
  // must be a pair that the policy reports, and records come in stream order
  // of the later single and then of the earlier. Records are counted against
  // their later single as they leave for the egress, or as they are withheld.
  // The history is cleared while the window is idle, because a time base
  // load can only happen then.
  //
  // An entering single takes the lowest free entry. Singles enter in stream
  // order, so an entry is freed once its single is closed, it is no earlier
  // partner of a single still open, and the newest stream time is more than
  // the window past its own. No later single can pair with it then, and no
  // open count needs it. Stream times are compared throughout, which for a
  // copy is its delayed time.
  localparam int unsigned HISTORY = 8 * RING_BLOCKS;
  localparam int unsigned HISTORY_W = $clog2(HISTORY);
  localparam int unsigned BLOCK_INDEX_W = $clog2(RING_BLOCKS);
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned REPORTED_W = 8;
  localparam int unsigned WAITING_W = 4;

  typedef struct packed {
    logic                    valid;
    logic                    checked;
    logic                    copy;
    logic [SEQ_W-1:0]        seq;
    kgl_time_t               stream_time;
    logic [RING_BLOCK_W-1:0] block;
    logic [ENERGY_W-1:0]     energy;
    logic [1:0]              partners;
    logic                    best_valid;
    logic [SEQ_W-1:0]        best_seq;
    logic [ENERGY_W-1:0]     best_energy;
    logic [REPORTED_W-1:0]   reported;
    logic [WAITING_W-1:0]    waiting;
  } history_t;

  localparam logic [1:0] PARTNERS_MANY = 2'd2;

  function automatic logic partners_in_window(input history_t first, input history_t second,
                                              input logic delayed);
    kgl_time_t span;
    span = time_before(first.stream_time, second.stream_time) ?
        second.stream_time - first.stream_time : first.stream_time - second.stream_time;
    return first.valid && second.valid && (first.seq != second.seq) &&
        (first.block != second.block) &&
        pair_map[BLOCK_INDEX_W'(first.block)][BLOCK_INDEX_W'(second.block)] &&
        pair_map[BLOCK_INDEX_W'(second.block)][BLOCK_INDEX_W'(first.block)] && (!delayed || (first.copy != second.copy)) &&
        (span <= kgl_time_t'(cfg.window));
  endfunction

  function automatic logic policy_candidate(input history_t first, input history_t second,
                                            input logic delayed);
    return partners_in_window(first, second, delayed);
  endfunction

  // Whether the policy reports the pair, ahead of the block order of a
  // delayed pair
  function automatic logic policy_reports(input history_t first, input history_t second,
                                          input logic delayed);
    logic candidate;
    candidate = partners_in_window(first, second, delayed);
    unique case (cfg.policy)
      POLICY_KILL_ALL: begin
        return candidate && (first.partners == 2'd1) && (second.partners == 2'd1);
      end
      POLICY_HIGHEST: begin
        return candidate && first.best_valid && second.best_valid &&
            (first.best_seq == second.seq) && (second.best_seq == first.seq);
      end
      default: begin
        return candidate;
      end
    endcase
  endfunction

  // Delayed pairs in block order, and only pairs whose A is owned
  function automatic logic block_order(input history_t first, input history_t second,
                                       input logic delayed);
    if (!delayed) begin
      return owned(first.block);
    end
    return first.copy ? first.block < second.block && owned(
        first.block
    ) : second.block < first.block && owned(
        second.block
    );
  endfunction

  for (genvar kind = 0; kind < 2; kind++) begin : g_window
    localparam logic DELAYED = kind == 1;

    typedef struct packed {
      logic                 found;
      logic [HISTORY_W-1:0] index;
    } lookup_t;

    history_t history_q[HISTORY];
    logic [HISTORY-1:0] earlier_q[HISTORY];
    logic [SEQ_W-1:0] seq_q;
    kgl_time_t newest_q;
    logic entered_q;
    logic [HISTORY-1:0] needed;
    logic [HISTORY-1:0] free_entry;
    logic room;
    logic [HISTORY_W-1:0] slot;
    logic [SEQ_W-1:0] last_later_q;
    logic [SEQ_W-1:0] last_earlier_q;
    logic record_seen_q;
    logic miscount_q;
    logic lost_q;
    logic [WAITING_W-1:0] waiting_total_q;
    logic sent;
    logic sent_known;
    logic pushed;
    logic pushed_known;
    logic withheld_counted;
    logic output_valid;
    logic [HISTORY_W-1:0] sent_later;
    logic [HISTORY_W-1:0] pushed_later;
    kgl_coinc_t record;
    history_t entering;
    lookup_t sent_a;
    lookup_t sent_b;
    lookup_t pushed_a;
    lookup_t pushed_b;
    history_t single_a;
    history_t single_b;
    logic [SEQ_W-1:0] later_seq;
    logic [SEQ_W-1:0] earlier_seq;

    function automatic lookup_t find(input logic copy, input kgl_time_t stream_time,
                                     input logic [RING_BLOCK_W-1:0] block);
      lookup_t result;
      result = '0;
      for (int entry = 0; entry < int'(HISTORY); entry++) begin
        if (history_q[entry].valid && (history_q[entry].copy == copy) &&
            (history_q[entry].stream_time == stream_time) && (history_q[entry].block == block))
        begin
          result.found = 1'b1;
          result.index = HISTORY_W'(entry);
        end
      end
      return result;
    endfunction

    // A is the copy in a delayed record, at its original time
    function automatic kgl_time_t stream_time_a(input kgl_coinc_t pair);
      return DELAYED ? pair.single_a.time_stamp + kgl_time_t'({cfg.delay, FRACTION_W'(0)}) :
          pair.single_a.time_stamp;
    endfunction

    function automatic logic [HISTORY_W-1:0] later_of(input lookup_t first, input lookup_t second);
      return (history_q[first.index].seq > history_q[second.index].seq) ? first.index :
          second.index;
    endfunction

    // Pairs the policy owes a single as the later of the two
    function automatic int owed_to(input int later);
      int owed;
      owed = 0;
      for (int earlier = 0; earlier < int'(HISTORY); earlier++) begin
        if (history_q[earlier].valid && (history_q[earlier].seq < history_q[later].seq) &&
            policy_reports(
                history_q[earlier], history_q[later], DELAYED
            ) && block_order(
                history_q[earlier], history_q[later], DELAYED
            )) begin
          owed++;
        end
      end
      return owed;
    endfunction

    assign sent = DELAYED ? delayed_sent : prompt_sent;
    assign output_valid = DELAYED ? coinc_egress_delayed_valid : coinc_egress_prompt_valid;
    assign pushed = window_report[kind] && window_report_ready[kind];
    assign record = DELAYED ? coinc_egress_delayed : coinc_egress_prompt;

    // Free entries, and the lowest of them for the next single
    always_comb begin
      needed = '0;
      for (int entry = 0; entry < int'(HISTORY); entry++) begin
        if (history_q[entry].valid && !history_q[entry].checked) begin
          needed = needed | earlier_q[entry];
        end
      end
      room = 1'b0;
      slot = '0;
      for (int entry = int'(HISTORY) - 1; entry >= 0; entry--) begin
        free_entry[entry] = !history_q[entry].valid || (history_q[entry].checked && !needed[entry] &&
            time_before(history_q[entry].stream_time + kgl_time_t'(cfg.window), newest_q));
        if (free_entry[entry]) begin
          room = 1'b1;
          slot = HISTORY_W'(entry);
        end
      end
    end

    always_comb begin
      entering             = '0;
      entering.valid       = 1'b1;
      entering.copy        = window_enter_copy[kind];
      entering.seq         = seq_q;
      entering.stream_time = window_enter_time[kind];
      entering.block       = window_enter_single[kind].block;
      entering.energy      = window_enter_single[kind].energy;
    end

    assign sent_a = find(DELAYED, stream_time_a(record), record.single_a.block);
    assign sent_b = find(1'b0, record.single_b.time_stamp, record.single_b.block);
    assign pushed_a = find(
        DELAYED,
        stream_time_a(
            window_report_record[kind]
        ),
        window_report_record[kind].single_a.block
    );
    assign pushed_b = find(
        1'b0,
        window_report_record[kind].single_b.time_stamp,
        window_report_record[kind].single_b.block
    );
    assign single_a = history_q[sent_a.index];
    assign single_b = history_q[sent_b.index];
    assign later_seq = (single_a.seq > single_b.seq) ? single_a.seq : single_b.seq;
    assign earlier_seq = (single_a.seq > single_b.seq) ? single_b.seq : single_a.seq;

    // A withheld pair that the policy would report stands for its record
    assign sent_known = sent && sent_a.found && sent_b.found;
    assign pushed_known = pushed_a.found && pushed_b.found;
    assign withheld_counted = window_withheld[kind] && pushed_known && policy_reports(
        history_q[pushed_a.index], history_q[pushed_b.index], DELAYED
    );
    assign sent_later = later_of(sent_a, sent_b);
    assign pushed_later = later_of(pushed_a, pushed_b);

    // Closing a single's count
    // A record waits in the output skid for as long as the egress queue is
    // full, while the array keeps taking singles, so a single is closed only
    // once the window's decided progress has passed its time and none of its
    // records is left in the skid. By then every pair it is the later single
    // of has been decided, and its records have gone or been withheld. A
    // single with no earlier partner is owed nothing, so it is closed as it
    // enters, and a held decided progress does not keep it open.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int entry = 0; entry < int'(HISTORY); entry++) begin
          history_q[entry].valid <= 1'b0;
        end
        seq_q           <= '0;
        newest_q        <= '0;
        entered_q       <= 1'b0;
        record_seen_q   <= 1'b0;
        miscount_q      <= 1'b0;
        lost_q          <= 1'b0;
        waiting_total_q <= '0;
      end else begin
        if (sent) begin
          record_seen_q  <= 1'b1;
          last_later_q   <= later_seq;
          last_earlier_q <= earlier_seq;
        end
        waiting_total_q <= waiting_total_q + WAITING_W'(pushed) - WAITING_W'(sent);

        // Records counted at the egress and at the gap test, and skid contents
        for (int entry = 0; entry < int'(HISTORY); entry++) begin
          logic                  sent_here;
          logic                  pushed_here;
          logic                  withheld_here;
          logic [REPORTED_W-1:0] reported_next;
          logic [ WAITING_W-1:0] waiting_next;

          sent_here = sent_known && (sent_later == HISTORY_W'(entry));
          pushed_here = pushed && pushed_known && (pushed_later == HISTORY_W'(entry));
          withheld_here = withheld_counted && (pushed_later == HISTORY_W'(entry));
          reported_next = history_q[entry].reported + REPORTED_W'(sent_here) +
              REPORTED_W'(withheld_here);
          waiting_next = history_q[entry].waiting + WAITING_W'(pushed_here) - WAITING_W'(sent_here);

          if (history_q[entry].valid) begin
            // A record after its single was closed, or one that never entered the skid
            if ((history_q[entry].checked && (sent_here || pushed_here || withheld_here)) ||
                (sent_here && history_q[entry].waiting == '0)) begin
              miscount_q <= 1'b1;
            end
            history_q[entry].reported <= reported_next;
            history_q[entry].waiting  <= waiting_next;

            if (!history_q[entry].checked && waiting_next == '0 && !time_before(
                    window_decided[kind], history_q[entry].stream_time
                )) begin
              if (owed_to(entry) != int'(reported_next)) begin
                miscount_q <= 1'b1;
              end
              history_q[entry].checked <= 1'b1;
            end
          end
        end

        for (int entry = 0; entry < int'(HISTORY); entry++) begin
          if (free_entry[entry]) begin
            history_q[entry].valid <= 1'b0;
          end
        end

        if (window_idle[kind]) begin
          for (int entry = 0; entry < int'(HISTORY); entry++) begin
            if (history_q[entry].valid && !history_q[entry].checked && ((owed_to(
                    entry
                ) != int'(history_q[entry].reported)) || (history_q[entry].waiting != '0))) begin
              miscount_q <= 1'b1;
            end
            history_q[entry].valid <= 1'b0;
          end
          record_seen_q <= 1'b0;
          entered_q     <= 1'b0;
        end else if (window_enter[kind]) begin
          history_t               added;
          logic     [HISTORY-1:0] earlier_partners;
          added    = entering;
          earlier_partners = '0;
          for (int entry = 0; entry < int'(HISTORY); entry++) begin
            if (partners_in_window(history_q[entry], entering, DELAYED)) begin
              earlier_partners[entry] = 1'b1;
              if (history_q[entry].partners != PARTNERS_MANY) begin
                history_q[entry].partners <= history_q[entry].partners + 1'b1;
              end
              if (!history_q[entry].best_valid ||
                  (entering.energy > history_q[entry].best_energy)) begin
                history_q[entry].best_valid  <= 1'b1;
                history_q[entry].best_seq    <= entering.seq;
                history_q[entry].best_energy <= entering.energy;
              end
              if (added.partners != PARTNERS_MANY) begin
                added.partners = added.partners + 1'b1;
              end
              if (!added.best_valid || (history_q[entry].energy > added.best_energy) ||
                  ((history_q[entry].energy == added.best_energy) &&
                   (history_q[entry].seq < added.best_seq))) begin
                added.best_valid  = 1'b1;
                added.best_seq    = history_q[entry].seq;
                added.best_energy = history_q[entry].energy;
              end
            end
          end

          added.checked = earlier_partners == '0;
          if (room) begin
            history_q[slot] <= added;
            earlier_q[slot] <= earlier_partners;
          end else begin
            lost_q <= 1'b1;
          end
          seq_q     <= seq_q + 1'b1;
          newest_q  <= entering.stream_time;
          entered_q <= 1'b1;
        end
      end
    end

    a_enter_energy :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_enter[kind] |-> window_enter_single[kind].energy >= cfg.energy_low &&
        window_enter_single[kind].energy <= cfg.energy_high);

    a_record_policy :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent |-> sent_a.found && sent_b.found && policy_reports(
        single_a, single_b, DELAYED
    ) && block_order(
        single_a, single_b, DELAYED
    ));

    a_withheld_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_withheld[kind] |-> gap_rule && !window_report[kind] && pushed_a.found &&
        pushed_b.found && policy_candidate(
        history_q[pushed_a.index], history_q[pushed_b.index], DELAYED
    ) && block_order(
        history_q[pushed_a.index], history_q[pushed_b.index], DELAYED
    ));

    a_report_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        pushed || window_withheld[kind] |-> pushed_known);

    // Records taken into the output skid and not yet sent keep it valid
    a_skid_records :
    assert property (@(posedge clk) disable iff (!rst_n) waiting_total_q != '0 |-> output_valid);

    a_record_stream_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent && record_seen_q |-> later_seq > last_later_q ||
        (later_seq == last_later_q && earlier_seq > last_earlier_q));

    a_pairs_complete :
    assert property (@(posedge clk) disable iff (!rst_n) !miscount_q);

    a_enter_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_enter[kind] && entered_q && !window_idle[kind] |-> !time_before(
        window_enter_time[kind], newest_q
    ));

    a_history_room :
    assert property (@(posedge clk) disable iff (!rst_n) !lost_q);
  end

  // Delay line
  // The checker keeps its own line of the singles copied, in order, until
  // their copies leave the delay unit. A single is copied as its original
  // leaves, and every copy held then must be at or after its time. The line
  // is in time order, so the oldest copy stands for all of them.
  localparam int unsigned LINE_DEPTH = 256;
  localparam int unsigned LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int unsigned LINE_COUNT_W = LINE_ADDR_W + 1;

  kgl_ring_single_t                    line_q            [LINE_DEPTH];
  logic             [ LINE_ADDR_W-1:0] line_first_q;
  logic             [ LINE_ADDR_W-1:0] line_next_q;
  logic             [LINE_COUNT_W-1:0] line_held_q;
  logic                                line_full;
  kgl_time_t                           line_oldest;
  logic                                delay_sent;
  logic                                original_out;
  logic                                copy_out;
  logic                                line_copied;
  logic                                delay_seen_q;
  kgl_time_t                           delay_last_q;
  logic                                delay_last_copy_q;

  assign delay_sent = delay_valid && delay_ready;
  assign original_out = delay_sent && !delay_copy && cfg.delayed_enable;
  assign copy_out = delay_sent && delay_copy;
  assign line_copied = original_out && !line_full;
  assign line_full = line_held_q == LINE_COUNT_W'(LINE_DEPTH);
  assign line_oldest = line_q[line_first_q].time_stamp + delay_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_first_q      <= '0;
      line_next_q       <= '0;
      line_held_q       <= '0;
      delay_seen_q      <= 1'b0;
      delay_last_q      <= '0;
      delay_last_copy_q <= 1'b0;
    end else begin
      if (line_copied) begin
        line_next_q <= line_next_q + 1'b1;
      end
      if (copy_out) begin
        line_first_q <= line_first_q + 1'b1;
      end
      line_held_q <= line_held_q + LINE_COUNT_W'(line_copied) - LINE_COUNT_W'(copy_out);
      if (delay_sent) begin
        delay_seen_q      <= 1'b1;
        delay_last_q      <= delay_stream_time;
        delay_last_copy_q <= delay_copy;
      end else if (delay_idle) begin
        delay_seen_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_copied) begin
      line_q[line_next_q] <= delay_single;
    end
  end

  a_delay_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n) delay_sent && delay_seen_q |-> !time_before(
      delay_stream_time, delay_last_q
  ) && !(delay_stream_time == delay_last_q && delay_last_copy_q && !delay_copy));
  a_delay_copy_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_out |-> line_held_q != '0 && delay_single == line_q[line_first_q] &&
      delay_stream_time == line_oldest);
  a_delay_held_at_or_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      original_out && line_held_q != '0 |-> !time_before(
      line_oldest, delay_single.time_stamp
  ));
  a_delay_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay_drop |-> original_out && line_full && owned(
      delay_single.block
  ));
  a_delay_drop_owned :
  assert property (@(posedge clk) disable iff (!rst_n) original_out && line_full && owned(
      delay_single.block
  ) |-> delay_drop);
  a_delay_copy_room :
  assert property (@(posedge clk) disable iff (!rst_n) original_out && !line_full |-> !delay_drop);
  a_delay_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) delay_idle |-> line_held_q == '0);

  // Counter strobes
  a_killed_range :
  assert property (@(posedge clk) disable iff (!rst_n) coinc_ctrl_events.killed != 2'd3);
  a_withheld_range :
  assert property (@(posedge clk) disable iff (!rst_n) coinc_ctrl_events.withheld != 2'd3);
  a_record_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) coinc_ctrl_events.prompt == $past(
      prompt_sent
  ) && coinc_ctrl_events.delayed == $past(
      delayed_sent
  ));

  // Idle, known values and reset
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      coinc_ctrl_idle |-> !coinc_egress_prompt_valid && !coinc_egress_delayed_valid);
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        coinc_casc_single_ready,
        coinc_egress_prompt_valid,
        coinc_egress_delayed_valid,
        coinc_ctrl_events,
        coinc_ctrl_idle
      }
  ));
  // Under a random initial state the synchronized reset can start low with no
  // falling edge, so reset values are only checked once a reset edge was seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk)
      reset_seen && !rst_n |-> !coinc_casc_single_ready && !coinc_egress_prompt_valid &&
      !coinc_egress_delayed_valid);

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_coinc_pair_map, casc_coinc_single_valid, casc_coinc_single,
                           casc_coinc_progress, casc_coinc_gap};

endmodule
