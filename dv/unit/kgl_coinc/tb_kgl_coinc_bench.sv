// One kgl_coinc with a stream driver, a progress model and a reference sorter
module tb_kgl_coinc_bench
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned RING_BLOCKS = 2 * NUM_BLOCKS;
  localparam int unsigned HOLDOFF_UNITS = 24 * 64;
  localparam int unsigned LINE_DEPTH = 256;
  localparam int unsigned BURST_UNITS = HOLDOFF_UNITS / NUM_BLOCKS + 1;
  localparam kgl_time_t BURST_STEP = kgl_time_t'(BURST_UNITS);
  localparam int unsigned RING_BURST_UNITS = HOLDOFF_UNITS / RING_BLOCKS + 1;
  localparam kgl_time_t RING_BURST_STEP = kgl_time_t'(RING_BURST_UNITS);

  logic                                                 rst_n = 1'b1;
  kgl_coinc_cfg_t                                       cfg;
  logic              [RING_BLOCKS-1:0][RING_BLOCKS-1:0] pair_map;
  logic                                                 in_valid = 1'b0;
  kgl_ring_single_t                                     in_single = '0;
  logic                                                 in_ready;
  kgl_time_t                                            progress = '0;
  kgl_gap_t          [  CASC_GAPS-1:0]                  gaps = '0;
  logic                                                 prompt_valid;
  kgl_coinc_t                                           prompt;
  logic                                                 prompt_ready = 1'b0;
  logic                                                 delayed_valid;
  kgl_coinc_t                                           delayed;
  logic                                                 delayed_ready = 1'b0;
  kgl_coinc_events_t                                    events;
  logic                                                 idle;

  kgl_coinc #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ctrl_coinc_cfg            (cfg),
      .ctrl_coinc_pair_map       (pair_map),
      .casc_coinc_single_valid   (in_valid),
      .casc_coinc_single         (in_single),
      .coinc_casc_single_ready   (in_ready),
      .casc_coinc_progress       (progress),
      .casc_coinc_gap            (gaps),
      .coinc_egress_prompt_valid (prompt_valid),
      .coinc_egress_prompt       (prompt),
      .egress_coinc_prompt_ready (prompt_ready),
      .coinc_egress_delayed_valid(delayed_valid),
      .coinc_egress_delayed      (delayed),
      .egress_coinc_delayed_ready(delayed_ready),
      .coinc_ctrl_events         (events),
      .coinc_ctrl_idle           (idle)
  );

  function automatic void fail(input string what);
    $display("FAIL tb_kgl_coinc: NUM_BLOCKS=%0d: %s at %0t", NUM_BLOCKS, what, $time);
    $fatal(1);
  endfunction

  // Reference sorter, written from the coincidence rules alone

  typedef struct {
    kgl_ring_single_t single;
    logic             copy;
    kgl_time_t        stream_time;
    longint           key;
    int               order;
  } item_t;

  typedef struct {
    kgl_coinc_t records[$];
    int         killed;
    int         withheld;
    int         overflows;
  } outcome_t;

  // Gaps of the remote stream as the cascade ring shows them. A growing
  // entry follows the progress up to its end, as the time-out gap follows
  // the floor. Every entry is forgotten once the progress has passed its end
  // plus 64*DELAY + 3*WINDOW.
  typedef struct {
    kgl_time_t first;
    kgl_time_t last;
    logic      grows;
  } gap_plan_t;

  gap_plan_t gap_plan[$];

  // The chip owns the ring blocks of its position
  function automatic logic owned(input logic [RING_BLOCK_W-1:0] block);
    logic position;
    position = cfg.ring_enable && cfg.ring_position;
    return (int'(block) >= int'(NUM_BLOCKS)) == position;
  endfunction

  function automatic logic gap_rule();
    return cfg.ring_enable && (cfg.policy == POLICY_KILL_ALL || cfg.policy == POLICY_HIGHEST);
  endfunction

  // Whether [first, last] of stream keys meets a planned gap, shifted by
  // the delay as well for the delayed window
  function automatic logic span_meets_gap(input longint first, input longint last,
                                          input logic delayed_window);
    foreach (gap_plan[g]) begin
      for (int shift = 0; shift < (delayed_window ? 2 : 1); shift++) begin
        longint gap_first;
        longint gap_last;
        gap_first = key_of(gap_plan[g].first) + shift * 64 * longint'(cfg.delay);
        gap_last  = key_of(gap_plan[g].last) + shift * 64 * longint'(cfg.delay);
        if (gap_first <= last && first <= gap_last) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  kgl_time_t key_base;

  function automatic longint key_of(input kgl_time_t t);
    kgl_time_t offset;
    offset = t - key_base;
    return longint'(offset);
  endfunction

  function automatic logic energy_ok(input kgl_ring_single_t s);
    return s.energy >= cfg.energy_low && s.energy <= cfg.energy_high;
  endfunction

  function automatic logic map_allows(input kgl_ring_single_t a, input kgl_ring_single_t b);
    int first;
    int second;
    first  = int'(a.block);
    second = int'(b.block);
    return pair_map[first][second] && pair_map[second][first];
  endfunction

  // Stream of one window in its merged order
  function automatic void window_stream(input kgl_ring_single_t singles[$], input logic with_copies,
                                        input int unsigned copy_limit, ref item_t items[$],
                                        ref int drops);
    item_t     item;
    kgl_time_t kept [$];
    items.delete();
    drops = 0;
    foreach (singles[i]) begin
      item.single      = singles[i];
      item.copy        = 1'b0;
      item.stream_time = singles[i].time_stamp;
      item.key         = key_of(item.stream_time);
      item.order       = 2 * i;
      items.push_back(item);
    end
    if (with_copies) begin
      foreach (singles[i]) begin
        // When the original leaves, the copies earlier than it have gone
        // and every later or equal copy is still held
        while (kept.size() != 0 && key_of(
            kept[0]
        ) < key_of(
            singles[i].time_stamp
        )) begin
          void'(kept.pop_front());
        end
        if (kept.size() >= int'(copy_limit)) begin
          if (owned(singles[i].block)) begin
            drops++;
          end
          continue;
        end
        kept.push_back(singles[i].time_stamp + kgl_time_t'({cfg.delay, 6'd0}));
        item.single      = singles[i];
        item.copy        = 1'b1;
        item.stream_time = singles[i].time_stamp + kgl_time_t'({cfg.delay, 6'd0});
        item.key         = key_of(item.stream_time);
        item.order       = 2 * i + 1;
        items.push_back(item);
      end
    end
    // Time, then the original first, then the order of the originals
    items.sort() with ({item.key, 1'(item.copy), 32'(item.order)});
  endfunction

  function automatic outcome_t sort_window(input item_t items[$], input logic delayed_window,
                                           input logic enabled);
    outcome_t result;
    logic     entered   [];
    int       partners  [];
    int       best      [];
    longint   last_key  [2 ] [RING_BLOCKS];
    logic     last_known[2 ] [RING_BLOCKS];
    int       first     [$ ];
    int       second    [$ ];
    int       count;
    result.killed    = 0;
    result.withheld  = 0;
    result.overflows = 0;
    count            = items.size();
    entered          = new[count];
    partners         = new[count];
    best             = new[count];
    for (int k = 0; k < 2; k++) begin
      for (int b = 0; b < int'(RING_BLOCKS); b++) begin
        last_known[k][b] = 1'b0;
      end
    end
    if (!enabled) begin
      return result;
    end

    // Window array entries, one alive per block and kind for twice the window
    for (int i = 0; i < count; i++) begin
      int kind;
      int block;
      kind = int'(items[i].copy);
      block = int'(items[i].single.block);
      entered[i] = 1'b0;
      partners[i] = 0;
      best[i] = -1;
      if (!energy_ok(items[i].single)) begin
        continue;
      end
      if (last_known[kind][block] && items[i].key - last_key[kind][block] <= 2 * cfg.window) begin
        if (owned(items[i].single.block)) begin
          result.overflows++;
        end
        continue;
      end
      entered[i] = 1'b1;
      last_known[kind][block] = 1'b1;
      last_key[kind][block] = items[i].key;
    end

    // Candidates in order of the later single, then the earlier
    for (int j = 0; j < count; j++) begin
      if (!entered[j]) continue;
      for (int i = 0; i < j; i++) begin
        if (!entered[i]) continue;
        if (items[j].key - items[i].key > longint'(cfg.window)) continue;
        if (items[i].single.block == items[j].single.block) continue;
        if (!map_allows(items[i].single, items[j].single)) continue;
        if (delayed_window && items[i].copy == items[j].copy) continue;
        first.push_back(i);
        second.push_back(j);
      end
    end

    // Partners and the highest-energy partner, earliest on a tie
    foreach (first[p]) begin
      int i;
      int j;
      i = first[p];
      j = second[p];
      partners[i]++;
      partners[j]++;
      if (best[i] < 0 || items[j].single.energy > items[best[i]].single.energy ||
          (items[j].single.energy == items[best[i]].single.energy && j < best[i])) begin
        best[i] = j;
      end
      if (best[j] < 0 || items[i].single.energy > items[best[j]].single.energy ||
          (items[i].single.energy == items[best[j]].single.energy && i < best[j])) begin
        best[j] = i;
      end
    end

    foreach (first[p]) begin
      int         i;
      int         j;
      int         a;
      int         b;
      logic       pass;
      kgl_coinc_t record;
      i = first[p];
      j = second[p];
      if (delayed_window) begin
        a = items[i].copy ? i : j;
        b = items[i].copy ? j : i;
        if (items[a].single.block >= items[b].single.block) continue;
      end else begin
        a = i;
        b = j;
      end
      if (!owned(items[a].single.block)) continue;
      if (gap_rule() && span_meets_gap(
              items[i].key - longint'(cfg.window),
              items[j].key + longint'(cfg.window),
              delayed_window
          )) begin
        result.withheld++;
        continue;
      end
      unique case (cfg.policy)
        POLICY_KILL_ALL: pass = partners[i] == 1 && partners[j] == 1;
        POLICY_HIGHEST:  pass = best[i] == j && best[j] == i;
        default:         pass = 1'b1;
      endcase
      if (!pass) begin
        result.killed++;
        continue;
      end
      record.delayed         = delayed_window;
      record.single_a        = items[a].single;
      record.single_b        = items[b].single;
      record.time_difference = DT_W'(items[b].key - items[a].key);
      result.records.push_back(record);
    end
    return result;
  endfunction

  // Stimulus

  kgl_ring_single_t stream                      [$];
  kgl_ring_single_t accepted                    [$];
  kgl_coinc_t       prompt_seen                 [$];
  kgl_coinc_t       delayed_seen                [$];
  int               sent = 0;
  int               valid_percent = 100;
  int               prompt_ready_percent = 100;
  int               delayed_ready_percent = 100;
  logic             outputs_held = 1'b0;
  logic             stream_closed = 1'b0;
  int               lag_limit = 4;
  int               prompt_events = 0;
  int               delayed_events = 0;
  int               killed_events = 0;
  int               withheld_events = 0;
  int               overflow_events = 0;
  int               drop_events = 0;
  int               input_stall_cycles = 0;
  kgl_time_t        target_history              [$];

  // Random single of a block after a given time
  function automatic kgl_ring_single_t make_single(input int block, input kgl_time_t t,
                                                   input int energy);
    kgl_ring_single_t s;
    s.time_stamp = t;
    s.block      = RING_BLOCK_W'(block);
    s.crystal    = CRYSTAL_W'($urandom());
    s.energy     = ENERGY_W'(energy);
    s.flags      = kgl_flags_t'($urandom());
    return s;
  endfunction

  logic in_ready_seen = 1'b0;
  logic progress_restart = 1'b1;
  int   restart_wait = 0;

  // Stream driver
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (!(in_valid && !in_ready_seen)) begin
      if (sent < stream.size() && restart_wait == 0 && !progress_restart && $urandom_range(
              99
          ) < valid_percent) begin
        in_valid  <= 1'b1;
        in_single <= stream[sent];
      end else begin
        in_valid <= 1'b0;
      end
    end
    prompt_ready  <= !outputs_held && $urandom_range(99) < prompt_ready_percent;
    delayed_ready <= !outputs_held && $urandom_range(99) < delayed_ready_percent;
  end

  // Progress: below the first single not yet accepted, taken a few cycles late
  always @(negedge clk) begin
    kgl_time_t target;
    if (sent < stream.size()) begin
      target = stream[sent].time_stamp - 1'b1;
    end else if (stream_closed) begin
      target = progress + 64;
    end else if (stream.size() != 0) begin
      target = stream[$].time_stamp;
    end else begin
      target = progress;
    end
    if (restart_wait != 0) begin
      restart_wait--;
    end
    target_history.push_back(target);
    while (target_history.size() > lag_limit + 1) begin
      void'(target_history.pop_front());
    end
    begin
      kgl_time_t lagged;
      lagged = target_history[$urandom_range(target_history.size()-1)];
      if (progress_restart && stream.size() != 0) begin
        // A new segment may start anywhere, as after a sync, and its first
        // single comes well after the progress has moved
        progress <= target;
        progress_restart = 1'b0;
        restart_wait = 16;
        target_history.delete();
        target_history.push_back(target);
      end else if (stream_closed && sent >= stream.size()) begin
        progress <= target;
      end else if (time_before(progress, lagged)) begin
        progress <= lagged;
      end
    end
  end

  // Monitors
  always @(posedge clk) begin
    in_ready_seen <= in_ready;
    if (rst_n) begin
      if (in_valid && in_ready) begin
        if (in_single != stream[sent]) begin
          fail("driver out of step");
        end
        accepted.push_back(in_single);
        sent <= sent + 1;
      end
      if (in_valid && !in_ready) begin
        input_stall_cycles++;
      end
      if (prompt_valid && prompt_ready) begin
        prompt_seen.push_back(prompt);
      end
      if (delayed_valid && delayed_ready) begin
        delayed_seen.push_back(delayed);
      end
      prompt_events += events.prompt;
      delayed_events += events.delayed;
      killed_events += int'(events.killed);
      withheld_events += int'(events.withheld);
      overflow_events += events.window_overflow;
      drop_events += events.delay_drop;
    end
  end

  // Gap table driver
  logic gap_gone[CASC_GAPS];

  always @(negedge clk) begin
    for (int g = 0; g < int'(CASC_GAPS); g++) begin
      if (g >= gap_plan.size() || progress_restart || restart_wait > 14) begin
        gaps[g] <= '0;
        gap_gone[g] = 1'b0;
      end else begin
        kgl_time_t last;
        kgl_time_t expiry;
        last = (gap_plan[g].grows && time_before(progress, gap_plan[g].last)) ? progress :
            gap_plan[g].last;
        expiry = gap_plan[g].last + kgl_time_t'({cfg.delay, 6'd0}) + kgl_time_t'(3 * cfg.window);
        if (time_before(expiry, progress)) begin
          gap_gone[g] = 1'b1;
        end
        gaps[g].valid <= !gap_gone[g] && !time_before(last, gap_plan[g].first);
        gaps[g].first <= gap_plan[g].first;
        gaps[g].last  <= last;
      end
    end
  end

  // Segments

  function automatic string describe(input kgl_coinc_t r);
    return $sformatf(
        "A blk %0d t %h e %0d, B blk %0d t %h e %0d, dt %0d",
        r.single_a.block,
        r.single_a.time_stamp,
        r.single_a.energy,
        r.single_b.block,
        r.single_b.time_stamp,
        r.single_b.energy,
        $signed(
            r.time_difference
        )
    );
  endfunction

  task automatic compare_records(input string name, input kgl_coinc_t expected[$],
                                 input kgl_coinc_t seen[$]);
    int limit;
    limit = (expected.size() < seen.size()) ? expected.size() : seen.size();
    for (int i = 0; i < limit; i++) begin
      if (expected[i] != seen[i]) begin
        fail($sformatf(
             "%s record %0d: got %s, expected %s", name, i, describe(seen[i]), describe(expected[i])
             ));
      end
    end
    if (expected.size() != seen.size()) begin
      fail($sformatf("%s: %0d records, expected %0d", name, seen.size(), expected.size()));
    end
  endtask

  task automatic clear_segment();
    stream.delete();
    accepted.delete();
    prompt_seen.delete();
    delayed_seen.delete();
    target_history.delete();
    sent             = 0;
    prompt_events    = 0;
    delayed_events   = 0;
    killed_events    = 0;
    withheld_events  = 0;
    overflow_events  = 0;
    drop_events      = 0;
    stream_closed    = 1'b0;
    progress_restart = 1'b1;
    gap_plan.delete();
  endtask

  // Send the stream, close it and check every record and counter. A hand
  // case also gives its delay-line drops, which the reference must agree with.
  task automatic run_segment(input string name, output outcome_t prompt_result,
                             output outcome_t delayed_result, input int drops_expected = -1);
    item_t prompt_items[$];
    item_t delayed_items[$];
    int    drops;
    int    waited;
    waited = 0;
    while (sent < stream.size()) begin
      @(posedge clk);
      if (++waited > 400000) fail({name, ": stream not accepted"});
    end
    stream_closed = 1'b1;
    outputs_held  = 1'b0;
    repeat (8) @(posedge clk);
    while (!idle) begin
      @(posedge clk);
      if (++waited > 400000) fail({name, ": not idle"});
    end
    repeat (4) @(posedge clk);

    key_base = (stream.size() != 0) ? stream[0].time_stamp - kgl_time_t'(1 << 20) : '0;
    window_stream(accepted, 1'b0, LINE_DEPTH, prompt_items, drops);
    prompt_result = sort_window(prompt_items, 1'b0, cfg.prompt_enable);
    window_stream(accepted, cfg.delayed_enable, LINE_DEPTH, delayed_items, drops);
    delayed_result = sort_window(delayed_items, 1'b1, cfg.delayed_enable);

    compare_records({name, " prompt"}, prompt_result.records, prompt_seen);
    compare_records({name, " delayed"}, delayed_result.records, delayed_seen);
    if (prompt_events != prompt_result.records.size() ||
        delayed_events != delayed_result.records.size()) begin
      fail($sformatf("%s: record strobes %0d and %0d", name, prompt_events, delayed_events));
    end
    if (killed_events != prompt_result.killed + delayed_result.killed) begin
      fail($sformatf(
           "%s: %0d killed, expected %0d",
           name,
           killed_events,
           prompt_result.killed + delayed_result.killed
           ));
    end
    if (withheld_events != prompt_result.withheld + delayed_result.withheld) begin
      fail($sformatf(
           "%s: %0d withheld, expected %0d",
           name,
           withheld_events,
           prompt_result.withheld + delayed_result.withheld
           ));
    end
    if (overflow_events != prompt_result.overflows + delayed_result.overflows) begin
      fail($sformatf(
           "%s: %0d overflows, expected %0d",
           name,
           overflow_events,
           prompt_result.overflows + delayed_result.overflows
           ));
    end
    if (drops_expected >= 0 && drops != drops_expected) begin
      fail($sformatf(
           "%s: reference gives %0d delay-line drops, not %0d", name, drops, drops_expected));
    end
    if (drop_events != drops) begin
      fail($sformatf("%s: %0d delay-line drops, expected %0d", name, drop_events, drops));
    end
    $display(
        "tb_kgl_coinc: NUM_BLOCKS=%0d: %s: %0d singles, %0d prompt, %0d delayed, %0d killed, %0d withheld, %0d overflows, %0d drops",
        NUM_BLOCKS, name, accepted.size(), prompt_seen.size(), delayed_seen.size(), killed_events,
        withheld_events, overflow_events, drop_events);
    clear_segment();
  endtask

  task automatic configure(input kgl_policy_e policy, input int window, input int delay);
    while (!idle) @(posedge clk);
    @(negedge clk);
    cfg.policy = policy;
    cfg.window = COINC_WINDOW_W'(window);
    cfg.delay  = COINC_DELAY_W'(delay);
    repeat (4) @(posedge clk);
  endtask

  // Blocks of the stream: the whole ring when the cascade is on
  function automatic int stream_blocks();
    return cfg.ring_enable ? int'(RING_BLOCKS) : int'(NUM_BLOCKS);
  endfunction

  // Random legal traffic: every block keeps the minimum hold-off, clusters
  // make multiples and pairs one delay apart make delayed coincidences
  task automatic random_stream(input kgl_time_t start, input int count, input int gap_mean);
    kgl_time_t        t;
    kgl_time_t        last   [RING_BLOCKS];
    logic             known  [RING_BLOCKS];
    kgl_ring_single_t pending[          $];
    for (int b = 0; b < int'(RING_BLOCKS); b++) begin
      known[b] = 1'b0;
    end
    t = start;
    while (stream.size() < count) begin
      int cluster;
      t = t + kgl_time_t'($urandom_range(2 * gap_mean, 1));
      cluster = ($urandom_range(99) < 30) ? $urandom_range(4, 2) : 1;
      pending.delete();
      for (int k = 0; k < cluster; k++) begin
        int        block;
        kgl_time_t when;
        block = $urandom_range(stream_blocks() - 1);
        when  = t + kgl_time_t'($urandom_range(cfg.window + 8));
        if (known[block] && (when - last[block]) < kgl_time_t'(HOLDOFF_UNITS)) continue;
        if (known[block] && (when - last[block]) > (kgl_time_t'(1) << 50)) continue;
        known[block] = 1'b1;
        last[block]  = when;
        pending.push_back(make_single(block, when, $urandom_range(1200, 200)));
      end
      pending.sort() with ({item.time_stamp - start, item.block});
      foreach (pending[i]) begin
        if (stream.size() != 0 && !time_before(
                stream[$].time_stamp, pending[i].time_stamp
            ) && !(stream[$].time_stamp == pending[i].time_stamp &&
                   stream[$].block < pending[i].block)) begin
          continue;
        end
        stream.push_back(pending[i]);
      end
    end
  endtask

  // Delayed partners: a second single about one delay after the first
  task automatic delayed_stream(input kgl_time_t start, input int pairs);
    kgl_ring_single_t all   [$];
    kgl_time_t        t;
    int               block;
    t = start;
    for (int p = 0; p < pairs; p++) begin
      int first_block;
      int second_block;
      int offset;
      first_block  = $urandom_range(stream_blocks() - 1);
      second_block = (first_block + $urandom_range(stream_blocks() - 1, 1)) % stream_blocks();
      offset       = $urandom_range(2 * int'(cfg.window) + 4) - int'(cfg.window) - 2;
      all.push_back(make_single(first_block, t, $urandom_range(900, 300)));
      all.push_back(make_single(
                    second_block,
                    t + kgl_time_t'({cfg.delay, 6'd0}) + kgl_time_t'(offset),
                    $urandom_range(
                        900, 300)
                    ));
      t = t + kgl_time_t'($urandom_range(3000, 1700));
    end
    all.sort() with ({item.time_stamp - start, item.block});
    // Keep the block hold-off
    begin
      kgl_time_t last [RING_BLOCKS];
      logic      known[RING_BLOCKS];
      for (int b = 0; b < int'(RING_BLOCKS); b++) known[b] = 1'b0;
      foreach (all[i]) begin
        block = int'(all[i].block);
        if (known[block] && (all[i].time_stamp - last[block]) < kgl_time_t'(HOLDOFF_UNITS)) begin
          continue;
        end
        known[block] = 1'b1;
        last[block]  = all[i].time_stamp;
        stream.push_back(all[i]);
      end
    end
  endtask

  task automatic pulse_reset();
    #1 rst_n = 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Tests

  initial begin
    outcome_t  prompt_result;
    outcome_t  delayed_result;
    kgl_time_t base;

    done = 1'b0;
    cfg = '0;
    cfg.window = 32;
    cfg.delay = 256;
    cfg.policy = POLICY_ALL_PAIRS;
    cfg.prompt_enable = 1'b1;
    cfg.delayed_enable = 1'b1;
    cfg.energy_low = 0;
    cfg.energy_high = 16'hFFFF;
    pair_map = '1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Delayed pairs with the original before and after the copy, by hand.
    // DELAY 1000 and WINDOW 32. X (block 2) at 5000 samples has its copy at
    // 6000 samples. Y (block 7) is 10 units before the copy and Z (block 9)
    // 20 units after it, so the delayed records are (X, Y, -10) and then
    // (X, Z, +20), and the prompt record is (Y, Z, 30). W (block 1) pairs
    // with the copy of V (block 11) against the block order and is dropped
    // without a count.
    configure(POLICY_ALL_PAIRS, 32, 1000);
    if (NUM_BLOCKS >= 14) begin
      kgl_ring_single_t x;
      kgl_ring_single_t y;
      kgl_ring_single_t z;
      kgl_ring_single_t v;
      kgl_ring_single_t w;
      kgl_coinc_t expected_delayed[$];
      kgl_coinc_t expected_prompt[$];
      kgl_coinc_t record;
      x = make_single(2, 54'd320000, 500);
      y = make_single(7, 54'd383990, 510);
      z = make_single(9, 54'd384020, 520);
      v = make_single(11, 54'd400000, 530);
      w = make_single(1, 54'd464005, 540);
      stream = '{x, y, z, v, w};
      record.delayed = 1'b1;
      record.single_a = x;
      record.single_b = y;
      record.time_difference = -16'sd10;
      expected_delayed.push_back(record);
      record.single_b = z;
      record.time_difference = 16'sd20;
      expected_delayed.push_back(record);
      record.delayed = 1'b0;
      record.single_a = y;
      record.single_b = z;
      record.time_difference = 16'sd30;
      expected_prompt.push_back(record);
      run_segment("hand delayed", prompt_result, delayed_result);
      compare_records("hand delayed vs hand prompt", expected_prompt, prompt_result.records);
      compare_records("hand delayed vs hand delayed", expected_delayed, delayed_result.records);
    end

    // Doubles and triples under each policy
    for (int policy = 0; policy < 3 && NUM_BLOCKS >= 14; policy++) begin
      configure(kgl_policy_e'(policy), 40, 300);
      base = 54'd1_000_000;
      // Double
      stream.push_back(make_single(1, base, 400));
      stream.push_back(make_single(5, base + 20, 600));
      // Triple inside one window, equal energies on two
      base = base + 64 * 100;
      stream.push_back(make_single(2, base, 500));
      stream.push_back(make_single(6, base + 10, 700));
      stream.push_back(make_single(9, base + 30, 700));
      // Chain: A-B and B-C in window, A-C not
      base = base + 64 * 100;
      stream.push_back(make_single(3, base, 800));
      stream.push_back(make_single(4, base + 30, 300));
      stream.push_back(make_single(8, base + 60, 900));
      // Equal times from two blocks
      base = base + 64 * 100;
      stream.push_back(make_single(10, base, 450));
      stream.push_back(make_single(12, base, 450));
      // Copy partners of the double and the triple
      base = 54'd1_000_000 + 64 * 300;
      stream.push_back(make_single(7, base + 5, 650));
      stream.push_back(make_single(0, base + 64 * 100 + 15, 640));
      stream.sort() with ({item.time_stamp, item.block});
      run_segment($sformatf("multiples policy %0d", policy), prompt_result, delayed_result);
      if (prompt_result.records.size() == 0) fail("multiples gave no prompt records");
    end

    // Energy window and pair map
    configure(POLICY_ALL_PAIRS, 64, 400);
    cfg.energy_low  = 300;
    cfg.energy_high = 900;
    pair_map[3][4]  = 1'b0;
    pair_map[6][2]  = 1'b0;
    random_stream(54'd5_000_000, 400, 64 * 6);
    run_segment("energy window and pair map", prompt_result, delayed_result);
    cfg.energy_low  = 0;
    cfg.energy_high = 16'hFFFF;
    pair_map        = '1;

    // Timestamp wrap inside a window
    configure(POLICY_HIGHEST, 48, 200);
    base = 54'h3F_FFFF_FFFF_FFFF - 54'd20;
    stream.push_back(make_single(4, base, 600));
    stream.push_back(make_single(9 % NUM_BLOCKS, base + 30, 610));
    stream.push_back(make_single(13 % NUM_BLOCKS, base + 64 * 200 + 10, 620));
    random_stream(base + 64 * 400, 300, 64 * 8);
    run_segment("wrap", prompt_result, delayed_result);

    // Random traffic under every policy with backpressure on all sides
    for (int round = 0; round < 6; round++) begin
      configure(kgl_policy_e'(round % 3), $urandom_range(255, 8), $urandom_range(1024, 9));
      if (int'(cfg.delay) * 64 <= 2 * int'(cfg.window)) cfg.delay = COINC_DELAY_W'(9);
      valid_percent         = $urandom_range(100, 20);
      prompt_ready_percent  = $urandom_range(100, 20);
      delayed_ready_percent = $urandom_range(100, 20);
      lag_limit             = $urandom_range(12, 0);
      random_stream(kgl_time_t'({$urandom(), $urandom()}), 600, 64 * $urandom_range(12, 2));
      run_segment($sformatf("random %0d", round), prompt_result, delayed_result);
      delayed_stream(kgl_time_t'({$urandom(), $urandom()}), 150);
      run_segment($sformatf("delayed %0d", round), prompt_result, delayed_result);
    end
    valid_percent         = 100;
    prompt_ready_percent  = 100;
    delayed_ready_percent = 100;

    // Long output backpressure while the delayed window fills
    configure(POLICY_ALL_PAIRS, 64, 1024);
    outputs_held = 1'b1;
    delayed_stream(54'd80_000_000, 400);
    fork
      begin
        repeat (30000) @(posedge clk);
        outputs_held = 1'b0;
      end
    join_none
    run_segment("held outputs", prompt_result, delayed_result);
    if (input_stall_cycles == 0) fail("held outputs never stalled the input");

    // Delay line overflow: a burst well inside one delay, which the hold-off
    // allows from nine blocks up
    configure(POLICY_ALL_PAIRS, 8, 1024);
    if (NUM_BLOCKS >= 9) begin
      kgl_time_t t;
      t = 54'd90_000_000;
      for (int i = 0; i < 300; i++) begin
        stream.push_back(make_single(i % NUM_BLOCKS, t, 500));
        t = t + BURST_STEP;
      end
      run_segment("delay line full", prompt_result, delayed_result, 300 - LINE_DEPTH);
    end

    // Window overflow: one block twice inside twice the window
    configure(POLICY_ALL_PAIRS, 40, 100);
    base = 54'd95_000_000;
    stream.push_back(make_single(3, base, 500));
    stream.push_back(make_single(5, base + 10, 500));
    stream.push_back(make_single(3, base + 60, 500));
    stream.push_back(make_single(3, base + 200, 500));
    run_segment("window overflow", prompt_result, delayed_result);
    if (prompt_result.overflows != 1) fail("window overflow case did not overflow");

    // Disabled windows report and count nothing
    configure(POLICY_KILL_ALL, 32, 256);
    cfg.delayed_enable = 1'b0;
    random_stream(54'd99_000_000, 200, 64 * 4);
    run_segment("delayed disabled", prompt_result, delayed_result);
    cfg.delayed_enable = 1'b1;
    cfg.prompt_enable  = 1'b0;
    random_stream(54'd99_900_000, 200, 64 * 4);
    run_segment("prompt disabled", prompt_result, delayed_result);
    cfg.prompt_enable = 1'b1;

    // Reset in mid-traffic, then a clean segment
    for (int round = 0; round < 3; round++) begin
      random_stream(kgl_time_t'({$urandom(), $urandom()}), 300, 64 * 3);
      prompt_ready_percent = 50;
      repeat ($urandom_range(1500, 100)) @(posedge clk);
      pulse_reset();
      clear_segment();
      repeat (3) @(posedge clk);
      if (prompt_valid || delayed_valid || !in_ready) begin
        fail("outputs or input not clean after reset");
      end
    end
    prompt_ready_percent = 100;
    configure(POLICY_HIGHEST, 100, 500);
    random_stream(54'd123_000_000, 500, 64 * 3);
    run_segment("after reset", prompt_result, delayed_result);

    // Delay line full as its oldest copies fall due around new singles
    // The 256 copies in the line start at t - 1, t and t + 1, and two singles
    // come at each of t, t + 1 and t + 2. The first of each two follows the
    // copy before it out of the line and is copied. The second finds 256
    // copies at or after its own time, the one at that time included, and is
    // dropped. The second round stalls the input and the delayed output, and
    // the drops must not change.
    for (int round = 0; round < 2 && NUM_BLOCKS >= 9; round++) begin
      kgl_time_t t;
      kgl_time_t delay_units;
      configure(POLICY_ALL_PAIRS, 8, 1024);
      delay_units = kgl_time_t'({cfg.delay, 6'd0});
      t = 54'd100_000_000 + delay_units;
      for (int i = 0; i < 3; i++) begin
        stream.push_back(make_single(i, t - delay_units - 1 + kgl_time_t'(i), 500));
      end
      for (int i = 3; i < int'(LINE_DEPTH); i++) begin
        stream.push_back(make_single(
                         i % NUM_BLOCKS, t - delay_units + 1 + BURST_STEP * kgl_time_t'(i), 500));
      end
      for (int step = 0; step < 3; step++) begin
        stream.push_back(make_single(3 + 2 * step, t + kgl_time_t'(step), 500));
        stream.push_back(make_single(4 + 2 * step, t + kgl_time_t'(step), 500));
      end
      if (round == 1) begin
        valid_percent         = 40;
        delayed_ready_percent = 30;
        lag_limit             = 12;
      end
      run_segment($sformatf("delay line full at equal times %0d", round), prompt_result,
                  delayed_result, 3);
    end
    valid_percent         = 100;
    delayed_ready_percent = 100;

    // Ownership by hand, at position 0 and then 1. Prompt pairs (3, N+2) and
    // (N+1, 5) and a delayed pair with the copy of block 2 and the original
    // of block N+4. Position 0 owns the first prompt pair and the delayed
    // one, position 1 the second prompt pair only.
    for (int position = 0; position < 2; position++) begin
      configure(POLICY_KILL_ALL, 32, 200);
      cfg.ring_enable   = 1'b1;
      cfg.ring_position = 1'(position);
      base              = 54'd150_000_000;
      stream.push_back(make_single(3, base, 500));
      stream.push_back(make_single(NUM_BLOCKS + 2, base + 10, 500));
      stream.push_back(make_single(NUM_BLOCKS + 1, base + 64 * 100, 500));
      stream.push_back(make_single(5, base + 64 * 100 + 20, 500));
      stream.push_back(make_single(2, base + 64 * 400, 500));
      stream.push_back(make_single(NUM_BLOCKS + 4, base + 64 * 600 + 7, 500));
      run_segment($sformatf("ownership at position %0d", position), prompt_result, delayed_result);
      if (prompt_result.records.size() != 1 || delayed_result.records.size() != 1 - position ||
          prompt_result.records[0].single_a.block != RING_BLOCK_W'((position == 1) ? NUM_BLOCKS + 1 : 3))
      begin
        fail("ownership hand case");
      end
    end

    // Gap rule by hand under kill all at position 0, WINDOW 32 and DELAY 200.
    // The pair (1, N+3) at t and t + 10 has the late single's gap at t + 40
    // within its span [t - 32, t + 42], so it is withheld. The pair (2, N+4)
    // far later meets no gap and is reported. The copy of block 4 at s meets
    // the original of block N+1 at s + 64*200 + 5, and a gap at s - 3 shifted
    // by the delay withholds that delayed pair. Under all pairs both are
    // reported and the gaps are ignored.
    for (int policy = 0; policy < 2; policy++) begin
      kgl_time_t t;
      kgl_time_t u;
      configure(policy == 0 ? POLICY_KILL_ALL : POLICY_ALL_PAIRS, 32, 200);
      cfg.ring_enable   = 1'b1;
      cfg.ring_position = 1'b0;
      t                 = 54'd160_000_000;
      u                 = t + 64 * 1000;
      stream.push_back(make_single(1, t, 500));
      stream.push_back(make_single(NUM_BLOCKS + 3, t + 10, 500));
      stream.push_back(make_single(2, t + 64 * 500, 500));
      stream.push_back(make_single(NUM_BLOCKS + 4, t + 64 * 500 + 9, 500));
      stream.push_back(make_single(4, u, 500));
      stream.push_back(make_single(NUM_BLOCKS + 1, u + 64 * 200 + 5, 500));
      gap_plan.push_back('{first: t + 40, last: t + 40, grows: 1'b0});
      gap_plan.push_back('{first: u - 3, last: u - 3, grows: 1'b0});
      run_segment($sformatf("gap by hand, policy %0d", int'(cfg.policy)), prompt_result,
                  delayed_result);
      if (policy == 0 && (prompt_result.records.size() != 1 || prompt_result.withheld != 1 ||
                          delayed_result.records.size() != 0 || delayed_result.withheld != 1))
      begin
        fail("gap hand case under kill all");
      end
      if (policy == 1 && (prompt_result.records.size() != 2 || prompt_result.withheld != 0 ||
                          delayed_result.records.size() != 1))
      begin
        fail("gap hand case under all pairs");
      end
    end

    // Two-position ring streams with ownership, every policy, with stalls
    for (int round = 0; round < 6; round++) begin
      configure(kgl_policy_e'(round % 3), $urandom_range(255, 8), $urandom_range(1024, 9));
      if (int'(cfg.delay) * 64 <= 2 * int'(cfg.window)) cfg.delay = COINC_DELAY_W'(9);
      cfg.ring_enable       = 1'b1;
      cfg.ring_position     = 1'(round / 3);
      valid_percent         = $urandom_range(100, 20);
      prompt_ready_percent  = $urandom_range(100, 20);
      delayed_ready_percent = $urandom_range(100, 20);
      lag_limit             = $urandom_range(12, 0);
      // Ring pair map with a few pairs removed, across the chips as well
      pair_map              = '1;
      for (int k = 0; k < 6; k++) begin
        pair_map[$urandom_range(RING_BLOCKS-1)][$urandom_range(RING_BLOCKS-1)] = 1'b0;
      end
      random_stream(kgl_time_t'({$urandom(), $urandom()}), 600, 64 * $urandom_range(12, 2));
      run_segment($sformatf("ring random %0d", round), prompt_result, delayed_result);
      delayed_stream(kgl_time_t'({$urandom(), $urandom()}), 150);
      run_segment($sformatf("ring delayed %0d", round), prompt_result, delayed_result);
    end

    pair_map = '1;

    // Gaps under each policy at both positions: fixed spans, a late single,
    // and a time-out span that grows with the progress. The outputs stall so
    // that decisions trail the progress by far more than the pipelines.
    for (int round = 0; round < 6; round++) begin
      int withheld_total;
      configure(kgl_policy_e'(round % 3), $urandom_range(120, 16), $urandom_range(400, 9));
      if (int'(cfg.delay) * 64 <= 2 * int'(cfg.window)) cfg.delay = COINC_DELAY_W'(9);
      cfg.ring_enable       = 1'b1;
      cfg.ring_position     = 1'(round / 3);
      valid_percent         = $urandom_range(100, 50);
      prompt_ready_percent  = $urandom_range(60, 10);
      delayed_ready_percent = $urandom_range(60, 10);
      lag_limit             = $urandom_range(12, 0);
      random_stream(kgl_time_t'({$urandom(), $urandom()}), 400, 64 * 3);
      gap_plan.push_back('{first: stream[60].time_stamp, last: stream[62].time_stamp, grows: 1'b0
                         });
      gap_plan.push_back('{first: stream[150].time_stamp, last: stream[150].time_stamp,
                         grows: 1'b0});
      gap_plan.push_back('{first: stream[230].time_stamp - 7, last: stream[260].time_stamp,
                         grows: 1'b1});
      gap_plan.push_back('{first: stream[330].time_stamp - 64 * int'(cfg.delay),
                         last: stream[331].time_stamp - 64 * int'(cfg.delay), grows: 1'b0});
      run_segment($sformatf("gaps %0d", round), prompt_result, delayed_result);
      withheld_total = prompt_result.withheld + delayed_result.withheld;
      if ((cfg.policy == POLICY_ALL_PAIRS) != (withheld_total == 0)) begin
        fail($sformatf(
             "gaps %0d: %0d withheld under policy %0d", round, withheld_total, int'(cfg.policy)));
      end
    end
    valid_percent         = 100;
    prompt_ready_percent  = 100;
    delayed_ready_percent = 100;

    // Delay line full and window overflow at position 1: only the own
    // singles count
    configure(POLICY_ALL_PAIRS, 8, 1024);
    cfg.ring_enable   = 1'b1;
    cfg.ring_position = 1'b1;
    begin
      kgl_time_t t;
      t = 54'd170_000_000;
      for (int i = 0; i < 300; i++) begin
        stream.push_back(make_single(i % RING_BLOCKS, t, 500));
        t = t + RING_BURST_STEP;
      end
    end
    // Of the 44 singles that find the line full, those of blocks N to 2N - 1
    // are owned
    begin
      int owned_drops;
      owned_drops = 0;
      for (int i = int'(LINE_DEPTH); i < 300; i++) begin
        if (i % int'(RING_BLOCKS) >= int'(NUM_BLOCKS)) owned_drops++;
      end
      run_segment("ring delay line full", prompt_result, delayed_result, owned_drops);
    end
    configure(POLICY_ALL_PAIRS, 40, 100);
    cfg.ring_position = 1'b0;
    base = 54'd180_000_000;
    stream.push_back(make_single(3, base, 500));
    stream.push_back(make_single(NUM_BLOCKS + 3, base + 5, 500));
    stream.push_back(make_single(5, base + 10, 500));
    stream.push_back(make_single(3, base + 60, 500));
    stream.push_back(make_single(NUM_BLOCKS + 3, base + 62, 500));
    run_segment("ring window overflow", prompt_result, delayed_result);
    // The copies of block 3 overflow in the delayed window as well
    if (prompt_result.overflows != 1 || delayed_result.overflows != 2) begin
      fail("ring window overflow counted other than for the own block");
    end

    // Cascade off with a full gap table: nothing is withheld and every
    // single is owned, as in a single chip
    configure(POLICY_KILL_ALL, 64, 300);
    cfg.ring_enable   = 1'b0;
    cfg.ring_position = 1'b1;
    random_stream(54'd190_000_000, 300, 64 * 3);
    for (int g = 0; g < int'(CASC_GAPS); g++) begin
      gap_plan.push_back('{first: stream[50*g].time_stamp, last: stream[50*g+20].time_stamp,
                         grows: 1'b0});
    end
    run_segment("cascade off with gaps", prompt_result, delayed_result);
    if (withheld_events != 0) fail("withheld with the cascade off");
    cfg.ring_position = 1'b0;

    done = 1'b1;
  end

endmodule
