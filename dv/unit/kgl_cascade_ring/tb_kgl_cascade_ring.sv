// Unit test of kgl_cascade_ring against a reference of the ring merge rules
module tb_kgl_cascade_ring
  import kgl_pkg::*;
;

  localparam int unsigned NUM_BLOCKS = 16;
  localparam int unsigned RECEIVE_DEPTH = 16;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned STALL_LIMIT = 6;
  localparam int unsigned EXPIRY_LIMIT = 4;
  localparam int unsigned SETTLE = 24;
  localparam int unsigned HISTORY = 4;
  localparam kgl_count_t FLOOR_OFFSET = kgl_count_t'(MERGE_BOUND) + kgl_count_t'(1);
  localparam kgl_count_t SPLIT_OFFSET = kgl_count_t'(MERGE_BOUND) - kgl_count_t'(CASC_SPLIT_MARGIN) +
      kgl_count_t'(1);
  localparam kgl_time_t ONE = kgl_time_t'(1);
  localparam kgl_time_t ZERO = kgl_time_t'(0);

  logic clk = 1'b0;
  always #2 clk = ~clk;

  // DUT ports
  logic rst_n = 1'b0;
  kgl_casc_cfg_t cfg = '0;
  kgl_coinc_cfg_t coinc_cfg = '0;
  kgl_count_t now = '0;
  logic restart = 1'b0;
  logic local_valid = 1'b0;
  kgl_ring_single_t local_single = '0;
  logic local_ready;
  // Driven on both edges, the falling one for the eager merge progress
  /* verilator lint_off MULTIDRIVEN */
  kgl_time_t local_progress = '0;
  /* verilator lint_on MULTIDRIVEN */
  logic head_valid = 1'b0;
  kgl_ring_single_t head = '0;
  logic head_pop;
  logic remote_progress_valid = 1'b0;
  kgl_time_t remote_progress = '0;
  kgl_time_t stream_bound = '0;
  logic gap_valid = 1'b0;
  kgl_time_t gap_first = '0;
  kgl_time_t gap_last = '0;
  logic ring_valid;
  kgl_ring_single_t ring_single;
  logic ring_ready = 1'b0;
  kgl_time_t ring_progress;
  kgl_gap_t [CASC_GAPS-1:0] gaps;
  logic event_rx_single;
  logic event_rx_late;
  logic timeout;
  logic idle;

  kgl_cascade_ring #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .coinc_cfg            (coinc_cfg),
      .now                  (now),
      .restart              (restart),
      .local_valid          (local_valid),
      .local_single         (local_single),
      .local_ready          (local_ready),
      .local_progress       (local_progress),
      .head_valid           (head_valid),
      .head                 (head),
      .head_pop             (head_pop),
      .remote_progress_valid(remote_progress_valid),
      .remote_progress      (remote_progress),
      .stream_bound         (stream_bound),
      .gap_valid            (gap_valid),
      .gap_first            (gap_first),
      .gap_last             (gap_last),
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

  // Stimulus settings, changed by the phases between clock edges
  int unsigned time_step = 4;  // cycles per sample, 0 freezes the time base
  int unsigned ready_percent = 100;
  int unsigned release_percent = 100;
  int unsigned send_percent = 100;
  int unsigned loss_percent = 0;
  int unsigned progress_period = 64;
  int unsigned latency_low = 10;
  int unsigned latency_high = 40;
  int unsigned progress_lag = 0;
  int unsigned spread = 256;
  int unsigned local_percent = 50;
  int unsigned remote_percent = 50;
  int unsigned both_percent = 10;
  logic generate_on = 1'b0;
  logic link_stall = 1'b0;  // beats wait on the link
  logic peer_silent = 1'b0;  // the peer sends nothing
  logic ready_hold = 1'b0;  // ring_ready forced low
  logic release_hold = 1'b0;  // the merge releases nothing
  logic progress_freeze = 1'b0;  // P stands still, so directed singles can be placed above it

  // Reference state
  typedef struct {
    logic is_single;
    logic lost;
    kgl_ring_single_t single;
    kgl_time_t progress;
    longint unsigned arrival;
  } link_item_t;

  typedef struct {
    kgl_time_t first;
    kgl_time_t last;
    logic from_timeout;
  } required_t;

  longint unsigned cycle = 0;
  longint unsigned run_cycles = 0;
  kgl_ring_single_t local_future[$];  // generated, not yet released
  kgl_ring_single_t local_held[$];  // released, not yet handed on
  longint unsigned local_release_cycle[$];
  kgl_ring_single_t remote_future[$];  // generated, not yet sent
  link_item_t link[$];
  kgl_ring_single_t receive_fifo[$];
  required_t required[$];
  kgl_time_t generate_time;
  kgl_time_t last_local_time;
  kgl_time_t last_remote_time;
  kgl_time_t progress_history[$];
  kgl_time_t remote_sent_progress;
  longint unsigned last_progress_cycle = 0;
  longint unsigned last_arrival = 0;
  longint unsigned last_delivery = 0;
  int unsigned lost_pending = 0;
  kgl_count_t now_history[HISTORY];
  int unsigned phase_cycle = 0;
  int unsigned step_phase = 0;
  logic enable_previous = 1'b0;
  logic restart_previous = 1'b0;
  int unsigned settle_count = 0;

  // Last handed single and progress
  logic have_last = 1'b0;
  kgl_ring_single_t last_out;
  logic have_progress = 1'b0;
  kgl_time_t last_progress;
  logic valid_previous = 1'b0;
  kgl_ring_single_t presented;
  logic timeout_expected = 1'b0;
  kgl_time_t presented_last;
  logic handed_previous = 1'b0;
  int unsigned stall_count = 0;
  int unsigned expiry_count[CASC_GAPS];
  kgl_gap_t gaps_previous[CASC_GAPS];

  // Counts
  longint unsigned count_local_in = 0;
  longint unsigned count_local_out = 0;
  longint unsigned count_remote_sent = 0;
  longint unsigned count_remote_lost = 0;
  longint unsigned count_remote_out = 0;
  longint unsigned count_remote_late = 0;
  longint unsigned count_event_single = 0;
  longint unsigned count_event_late = 0;
  longint unsigned count_gaps_received = 0;
  longint unsigned count_checks = 0;
  longint unsigned count_timeout_cycles = 0;
  longint unsigned count_equal_times = 0;
  int unsigned failures = 0;

  function automatic void fail(input string what);
    failures++;
    $display("FAIL tb_kgl_cascade_ring: %s at cycle %0d", what, cycle);
    if (failures > 20) begin
      $fatal(1);
    end
  endfunction

  // Time helpers
  function automatic kgl_time_t floor_at(input kgl_count_t count);
    return {count - FLOOR_OFFSET - kgl_count_t'(cfg.slack), {FRACTION_W{1'b1}}};
  endfunction

  function automatic kgl_time_t horizon_at(input kgl_count_t count);
    return {count - kgl_count_t'(MERGE_BOUND), {FRACTION_W{1'b0}}};
  endfunction

  function automatic logic not_before(input kgl_time_t a, input kgl_time_t b);
    return !time_before(a, b);
  endfunction

  function automatic logic key_before(input kgl_ring_single_t a, input kgl_ring_single_t b);
    return time_before(a.time_stamp, b.time_stamp) ||
        (a.time_stamp == b.time_stamp && a.block < b.block);
  endfunction

  function automatic logic own_block(input logic [RING_BLOCK_W-1:0] block);
    logic position;
    position = cfg.enable && cfg.position;
    return (block >= RING_BLOCK_W'(position ? NUM_BLOCKS : 0)) &&
        (block < RING_BLOCK_W'(position ? 2 * NUM_BLOCKS : NUM_BLOCKS));
  endfunction

  function automatic kgl_time_t margin();
    return kgl_time_t'({coinc_cfg.delay, {FRACTION_W{1'b0}}}) + kgl_time_t'(3 * coinc_cfg.window);
  endfunction

  // Used remote progress as of this cycle
  function automatic logic pr_usable();
    return remote_progress_valid && cfg.enable && enable_previous && !restart;
  endfunction

  function automatic kgl_time_t used_now();
    kgl_time_t floor_time;
    floor_time = floor_at(now);
    if (pr_usable() && not_before(remote_progress, floor_time)) begin
      return remote_progress;
    end
    return floor_time;
  endfunction

  function automatic kgl_ring_single_t make_single(input logic own, input kgl_time_t t);
    kgl_ring_single_t s;
    logic position;
    position = own ? (cfg.enable && cfg.position) : !cfg.position;
    s.time_stamp = t;
    s.block = RING_BLOCK_W'($urandom_range(NUM_BLOCKS - 1)) +
        (position ? RING_BLOCK_W'(NUM_BLOCKS) : RING_BLOCK_W'(0));
    s.crystal = CRYSTAL_W'($urandom());
    s.energy = ENERGY_W'($urandom());
    s.flags = kgl_flags_t'($urandom());
    return s;
  endfunction

  // Merge progress: below the horizon and below every single not released
  function automatic kgl_time_t local_progress_now(input logic releasing);
    kgl_time_t p;
    p = horizon_at(now) - 1'b1;
    if (local_future.size() > (releasing ? 1 : 0)) begin
      kgl_time_t next_time;
      next_time = local_future[releasing?1 : 0].time_stamp;
      if (time_before(next_time - 1'b1, p)) begin
        p = next_time - 1'b1;
      end
    end
    return p;
  endfunction

  function automatic kgl_time_t remote_progress_now();
    kgl_time_t p;
    p = horizon_at(now) - 1'b1;
    if (remote_future.size() != 0 && time_before(remote_future[0].time_stamp - 1'b1, p)) begin
      p = remote_future[0].time_stamp - 1'b1;
    end
    return p;
  endfunction

  task automatic clear_reference();
    local_future.delete();
    local_held.delete();
    local_release_cycle.delete();
    remote_future.delete();
    link.delete();
    receive_fifo.delete();
    required.delete();
    progress_history.delete();
    lost_pending = 0;
    have_last = 1'b0;
    have_progress = 1'b0;
    stall_count = 0;
    settle_count = 0;
    for (int i = 0; i < CASC_GAPS; i++) begin
      expiry_count[i] = 0;
    end
  endtask

  // Generation runs a little ahead of the horizon on both sides
  task automatic generate_singles();
    kgl_time_t limit;
    limit = horizon_at(now) + kgl_time_t'(64 * 64);
    if (!generate_on) begin
      return;
    end
    if (time_before(generate_time, horizon_at(now))) begin
      generate_time = horizon_at(now);
    end
    while (time_before(
        generate_time, limit
    )) begin
      int unsigned pick;
      generate_time = generate_time + kgl_time_t'($urandom_range(spread, 1));
      pick = $urandom_range(99);
      if (pick < both_percent) begin
        add_local(generate_time);
        add_remote(generate_time);
      end else if (pick < both_percent + local_percent) begin
        add_local(generate_time);
      end else if (pick < both_percent + local_percent + remote_percent) begin
        add_remote(generate_time);
      end
    end
  endtask

  task automatic add_local(input kgl_time_t t);
    if (time_before(last_local_time, t) && time_before(local_progress, t)) begin
      local_future.push_back(make_single(1'b1, t));
      last_local_time = t;
    end
  endtask

  task automatic add_remote(input kgl_time_t t);
    if (cfg.enable && time_before(
            last_remote_time, t
        ) && time_before(
            remote_sent_progress, t
        )) begin
      remote_future.push_back(make_single(1'b0, t));
      last_remote_time = t;
    end
  endtask

  // Coverage of required gaps by one table entry
  function automatic logic covered(input kgl_time_t first, input kgl_time_t last);
    for (int i = 0; i < CASC_GAPS; i++) begin
      if (gaps[i].valid && not_before(first, gaps[i].first) && not_before(gaps[i].last, last)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Check and drive, once per cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      fail("watchdog");
      $fatal(1);
    end
    if (!rst_n) begin
      clear_reference();
      local_valid <= 1'b0;
      head_valid <= 1'b0;
      remote_progress_valid <= 1'b0;
      gap_valid <= 1'b0;
      valid_previous <= 1'b0;
      handed_previous <= 1'b0;
      timeout_expected <= 1'b0;
      enable_previous <= 1'b0;
      restart_previous <= 1'b0;
    end else begin
      logic handed;
      logic dropped;
      logic first_cycle;
      kgl_time_t floor_time;
      kgl_time_t floor_stage;
      kgl_time_t used;
      logic clear_now;

      run_cycles <= run_cycles + 1;
      handed = ring_valid && ring_ready;
      floor_time = floor_at(now);
      floor_stage = floor_at(now_history[1]);
      used = used_now();
      clear_now = restart || (cfg.enable != enable_previous);
      if (settle_count < SETTLE) begin
        settle_count++;
      end
      if (restart || !cfg.enable) begin
        required.delete();
      end
      if (restart) begin
        settle_count  = 0;
        have_progress = 1'b0;
        have_last     = 1'b0;
      end
      if (cfg.enable && !enable_previous) begin
        settle_count  = 0;
        have_progress = 1'b0;
      end
      if (cfg.enable != enable_previous) begin
        required.delete();
      end

      // Ring stream
      first_cycle = ring_valid && !(valid_previous && !handed_previous);
      if (ring_valid && !first_cycle && ring_single != presented) begin
        fail("ring single changed while held");
      end
      if (handed) begin
        if (have_last && !key_before(last_out, ring_single)) begin
          fail($sformatf(
               "ring stream went back: %h/%0d after %h/%0d",
               ring_single.time_stamp,
               ring_single.block,
               last_out.time_stamp,
               last_out.block
               ));
        end
        if (!time_before(ring_progress, ring_single.time_stamp)) begin
          fail($sformatf(
               "single %h block %0d at or below the ring progress %h",
               ring_single.time_stamp,
               ring_single.block,
               ring_progress
               ));
        end
        if (own_block(ring_single.block)) begin
          if (local_held.size() == 0) begin
            fail("local single out that was never released");
          end else begin
            if (ring_single != local_held[0]) begin
              fail($sformatf(
                   "local single %h out, expected %h",
                   ring_single.time_stamp,
                   local_held[0].time_stamp
                   ));
            end
            void'(local_held.pop_front());
            void'(local_release_cycle.pop_front());
          end
          count_local_out++;
          if (head_pop) begin
            fail("receive FIFO popped with a local single");
          end
        end else begin
          if (!cfg.enable) begin
            fail("remote single out with the cascade disabled");
          end
          if (receive_fifo.size() == 0 || ring_single != receive_fifo[0]) begin
            fail("remote single out that is not the receive FIFO head");
          end
          if (!head_pop || !event_rx_single) begin
            fail("remote single out without its pop and event");
          end
          count_remote_out++;
        end
        have_last = 1'b1;
        last_out  = ring_single;
      end
      presented = ring_single;

      // Late test at the head, against F of the stage 0 cycle
      if (ring_valid && first_cycle && !own_block(ring_single.block)) begin
        if (!time_before(floor_at(now_history[1]), ring_single.time_stamp)) begin
          fail($sformatf(
               "remote single %h taken at or below F %h",
               ring_single.time_stamp,
               floor_at(
                   now_history[1]
               )
               ));
        end
      end
      dropped = head_pop && !(handed && !own_block(ring_single.block));
      if (dropped) begin
        if (receive_fifo.size() == 0) begin
          fail("pop of an empty receive FIFO");
        end else begin
          if (!not_before(floor_stage, receive_fifo[0].time_stamp)) begin
            fail($sformatf("late drop of %h above F %h", receive_fifo[0].time_stamp, floor_stage));
          end
          required.push_back('{receive_fifo[0].time_stamp, receive_fifo[0].time_stamp, 1'b0});
          count_remote_late++;
        end
        if (!event_rx_late) begin
          fail("late drop without its event");
        end
      end
      if (event_rx_late && !dropped) begin
        fail("late event without a drop");
      end
      if (event_rx_single && !(handed && !own_block(ring_single.block))) begin
        fail("remote single event without a remote single");
      end
      count_event_single += event_rx_single ? 1 : 0;
      count_event_late += event_rx_late ? 1 : 0;
      if (head_pop && receive_fifo.size() != 0) begin
        void'(receive_fifo.pop_front());
      end

      // Ring progress never goes back
      if (have_progress && time_before(
              ring_progress, last_progress
          ) && settle_count >= SETTLE) begin
        fail($sformatf("ring progress went back from %h to %h", last_progress, ring_progress));
      end
      if (settle_count >= SETTLE) begin
        have_progress = 1'b1;
        last_progress = ring_progress;
      end
      foreach (local_held[i]) begin
        if (settle_count >= SETTLE && !time_before(ring_progress, local_held[i].time_stamp)) begin
          fail($sformatf(
               "ring progress %h covers held local single %h",
               ring_progress,
               local_held[i].time_stamp
               ));
          break;
        end
      end

      // Nothing waits once its rule lets it go
      begin
        logic local_visible;
        logic remote_visible;
        logic remote_late;
        logic eligible;
        local_visible = local_held.size() != 0 && local_release_cycle[0] < cycle;
        remote_visible = cfg.enable && receive_fifo.size() != 0;
        remote_late = remote_visible && not_before(floor_time, receive_fifo[0].time_stamp);
        eligible = 1'b0;
        if (remote_late) begin
          eligible = 1'b1;
        end else if (local_visible && remote_visible) begin
          eligible = 1'b1;
        end else if (local_visible) begin
          eligible = !cfg.enable ||
              not_before(used + (cfg.position ? ZERO : ONE), local_held[0].time_stamp);
        end else if (remote_visible) begin
          eligible =
              not_before(local_progress + (cfg.position ? ONE : ZERO), receive_fifo[0].time_stamp);
        end
        if (eligible && !ready_hold && ring_ready && !handed && !dropped && !ring_valid) begin
          stall_count++;
        end else if (handed || dropped || !eligible) begin
          stall_count = 0;
        end
        if (stall_count > STALL_LIMIT) begin
          fail("ring merge waits with a single it may take");
          stall_count = 0;
        end
      end

      // Time-out status, registered from the previous cycle
      if (timeout != timeout_expected) begin
        fail($sformatf("TIMEOUT %0d, expected %0d", timeout, timeout_expected));
      end
      timeout_expected <= cfg.enable && !(pr_usable() && not_before(remote_progress, floor_time));

      // Gaps: every span the ring progress has crossed is covered
      if (cfg.enable && enable_previous && settle_count >= SETTLE) begin
        if (timeout) begin
          count_timeout_cycles++;
        end
        if (time_before(
                remote_progress_valid ? remote_progress : floor_time, floor_time
            ) || !remote_progress_valid) begin
          if (not_before(floor_time, stream_bound) && not_before(ring_progress, stream_bound)) begin
            kgl_time_t crossed;
            crossed = time_before(floor_time, ring_progress) ? floor_time : ring_progress;
            if (required.size() != 0 && required[$].from_timeout &&
                required[$].first == stream_bound) begin
              if (time_before(required[$].last, crossed)) begin
                required[$].last = crossed;
              end
            end else begin
              required.push_back('{stream_bound, crossed, 1'b1});
            end
          end
        end
        for (int i = 0; i < required.size(); i++) begin
          kgl_time_t end_time;
          if (time_before(required[i].last + margin(), ring_progress)) begin
            required.delete(i);
            i--;
            continue;
          end
          if (!not_before(ring_progress, required[i].first)) begin
            continue;
          end
          end_time = time_before(ring_progress, required[i].last) ? ring_progress :
              required[i].last;
          count_checks++;
          if (!covered(required[i].first, end_time)) begin
            fail($sformatf(
                 "gap %h..%h crossed by ring progress %h is not in the table",
                 required[i].first,
                 end_time,
                 ring_progress
                 ));
            for (int j = 0; j < CASC_GAPS; j++) begin
              $display("  entry %0d: %0d %h..%h", j, gaps[j].valid, gaps[j].first, gaps[j].last);
            end
            required.delete(i);
            i--;
          end
        end
      end

      // Entries go once the ring progress passed their end and the margin
      for (int i = 0; i < CASC_GAPS; i++) begin
        if (!cfg.enable && gaps[i].valid) begin
          fail("gap entry with the cascade disabled");
        end
        if (gaps[i] != gaps_previous[i]) begin
          expiry_count[i] = 0;
        end
        if (gaps[i].valid && settle_count >= SETTLE && time_before(
                gaps[i].last + margin(), ring_progress
            )) begin
          expiry_count[i]++;
          if (expiry_count[i] > EXPIRY_LIMIT) begin
            fail($sformatf(
                 "gap entry %0d (%h..%h) kept past its expiry", i, gaps[i].first, gaps[i].last));
            expiry_count[i] = 0;
          end
        end
        gaps_previous[i] = gaps[i];
      end
      if (restart_previous && (gaps[0].valid || gaps[1].valid || gaps[2].valid || gaps[3].valid))
          begin
        fail("gap table not emptied by a restart");
      end

      if (!cfg.enable && (head_pop || timeout || event_rx_single || event_rx_late)) begin
        fail("remote side active with the cascade disabled");
      end

      // Local release
      if (local_valid && local_ready) begin
        local_held.push_back(local_single);
        local_release_cycle.push_back(cycle);
        void'(local_future.pop_front());
        count_local_in++;
      end

      // Time base
      for (int i = HISTORY - 1; i > 0; i--) begin
        now_history[i] = now_history[i-1];
      end
      now_history[0] = now;
      restart_previous <= restart;
      restart <= 1'b0;
      enable_previous <= cfg.enable;
      if (time_step != 0) begin
        step_phase++;
        if (step_phase >= time_step) begin
          step_phase = 0;
          now <= now + 1'b1;
        end
      end

      generate_singles();

      // Next release, and P covering only what is released by now
      begin
        logic release_next;
        kgl_time_t progress_next;
        release_next = 1'b0;
        if (local_valid && !local_ready) begin
          release_next = 1'b1;
        end else if (!release_hold && local_future.size() != 0 && time_before(
                local_future[0].time_stamp, horizon_at(now)
            ) && $urandom_range(
                99
            ) < release_percent) begin
          release_next = 1'b1;
        end
        if (release_next && !(local_valid && !local_ready)) begin
          local_single <= local_future[0];
        end
        local_valid <= release_next;
        // P of the next cycle covers what is released up to this one; the
        // eager mode below also covers a single released in the same cycle
        progress_next = local_progress_now(1'b0);
        progress_history.push_back(progress_next);
        if (progress_history.size() > progress_lag + 1) begin
          void'(progress_history.pop_front());
        end
        if (!progress_freeze && time_before(local_progress, progress_history[0])) begin
          local_progress <= progress_history[0];
        end
      end

      // Remote chip and link
      if (!peer_silent && cfg.enable) begin
        if (remote_future.size() != 0 && time_before(
                remote_future[0].time_stamp, horizon_at(now)
            ) && $urandom_range(
                99
            ) < send_percent) begin
          link_item_t item;
          item.is_single = 1'b1;
          item.single = remote_future.pop_front();
          item.lost = $urandom_range(99) < loss_percent;
          item.progress = '0;
          item.arrival = cycle + longint'($urandom_range(latency_high, latency_low));
          if (item.arrival < last_arrival + 2) begin
            item.arrival = last_arrival + 2;
          end
          last_arrival = item.arrival;
          link.push_back(item);
          count_remote_sent++;
        end else if (cycle >= last_progress_cycle + longint'(progress_period)) begin
          link_item_t item;
          item.is_single = 1'b0;
          item.single = '0;
          item.lost = $urandom_range(99) < loss_percent;
          item.progress = remote_progress_now();
          remote_sent_progress = item.progress;
          item.arrival = cycle + longint'($urandom_range(latency_high, latency_low));
          if (item.arrival < last_arrival + 2) begin
            item.arrival = last_arrival + 2;
          end
          last_arrival = item.arrival;
          link.push_back(item);
          last_progress_cycle = cycle;
        end
      end

      // Delivery into the receive FIFO, one packet every two cycles
      gap_valid <= 1'b0;
      if (restart || (cfg.enable && !enable_previous)) begin
        remote_progress_valid <= 1'b0;
        stream_bound <= floor_at(restart ? now : now) + 1'b1;
      end else if (!link_stall && link.size() != 0 && link[0].arrival <= cycle &&
                   cycle >= last_delivery + 2 &&
                   (!link[0].is_single || receive_fifo.size() < RECEIVE_DEPTH)) begin
        link_item_t item;
        kgl_time_t  bound_next;
        item = link.pop_front();
        last_delivery = cycle;
        bound_next = stream_bound;
        if (item.lost) begin
          lost_pending++;
          if (item.is_single) begin
            count_remote_lost++;
          end
        end else begin
          if (lost_pending != 0) begin
            gap_valid <= 1'b1;
            gap_first <= stream_bound;
            presented_last = item.is_single ? item.single.time_stamp :
                {now - SPLIT_OFFSET, {FRACTION_W{1'b1}}};
            gap_last <= item.is_single ? item.single.time_stamp :
                {now - SPLIT_OFFSET, {FRACTION_W{1'b1}}};
            required.push_back(
                '{stream_bound,
                item.is_single ? item.single.time_stamp : {now - SPLIT_OFFSET, {FRACTION_W{1'b1}}},
                1'b0});
            count_gaps_received++;
            lost_pending = 0;
          end
          if (item.is_single) begin
            receive_fifo.push_back(item.single);
            if (time_before(bound_next, item.single.time_stamp)) begin
              bound_next = item.single.time_stamp;
            end
          end else begin
            if (!remote_progress_valid || time_before(remote_progress, item.progress)) begin
              remote_progress <= item.progress;
              if (time_before(bound_next, item.progress + 1'b1)) begin
                bound_next = item.progress + 1'b1;
              end
            end
            remote_progress_valid <= 1'b1;
          end
          stream_bound <= bound_next;
        end
      end

      head_valid <= 1'b0;
      if (receive_fifo.size() != 0) begin
        head_valid <= 1'b1;
        head <= receive_fifo[0];
      end

      ring_ready <= !ready_hold && ($urandom_range(99) < ready_percent);
      valid_previous <= ring_valid;
      handed_previous <= handed;
    end
  end

  // Eager P: a single accepted in this cycle may already be covered
  logic progress_eager = 1'b0;

  always @(negedge clk) begin
    if (rst_n && progress_eager && !progress_freeze && progress_lag == 0 && local_valid &&
        local_ready) begin
      kgl_time_t p;
      p = horizon_at(now) - 1'b1;
      if (local_future.size() > 1 && time_before(local_future[1].time_stamp - 1'b1, p)) begin
        p = local_future[1].time_stamp - 1'b1;
      end
      if (time_before(local_progress, p)) begin
        local_progress <= p;
      end
    end
  end

  // Debug trace between two cycles given as plusargs
  longint unsigned trace_from = 0;
  longint unsigned trace_to = 0;

  initial begin
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  always @(posedge clk) begin
    if (cycle >= trace_from && cycle < trace_to) begin
      $display(
          "%0d now %h F %h pr %0d/%h S %h P %h | hold %0d/%h head %0d/%h | act %0d prog %h ring %0d/%0d %h pop %0d late %0d | timeout %0d track %0d/%0d",
          cycle, now, floor_at(now), remote_progress_valid, remote_progress, stream_bound,
          local_progress, u_dut.hold_valid, u_dut.hold_head.time_stamp, head_valid,
          head.time_stamp, u_dut.action_s2, u_dut.progress_s2, ring_valid, ring_ready,
          ring_progress, head_pop, u_dut.late_s2, timeout, u_dut.tracked_q, u_dut.tracked_index_q);
      for (int j = 0; j < CASC_GAPS; j++) begin
        $display("    entry %0d: %0d %h..%h", j, gaps[j].valid, gaps[j].first, gaps[j].last);
      end
    end
  end

  // Phases
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic start(input logic enable, input logic position, input kgl_count_t count);
    @(negedge clk);
    rst_n = 1'b0;
    cfg.enable = enable;
    cfg.position = position;
    cfg.slack = CASC_SLACK_W'(CASC_SLACK_RESET);
    cfg.digest = '0;
    coinc_cfg.delay = COINC_DELAY_W'(16);
    coinc_cfg.window = COINC_WINDOW_W'(32);
    now = count;
    local_progress = horizon_at(count) - 1'b1;
    remote_progress = '0;
    stream_bound = floor_at(count) + 1'b1;
    generate_time = horizon_at(count);
    last_local_time = generate_time;
    last_remote_time = generate_time;
    remote_sent_progress = generate_time - 1'b1;
    generate_on = 1'b0;
    link_stall = 1'b0;
    ready_hold = 1'b0;
    release_hold = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(SETTLE);
  endtask

  task automatic drain(input string name);
    int unsigned waited;
    generate_on = 1'b0;
    link_stall = 1'b0;
    peer_silent = 1'b0;
    ready_hold = 1'b0;
    release_hold = 1'b0;
    waited = 0;
    while ((local_future.size() != 0 || local_held.size() != 0 || remote_future.size() != 0 ||
            link.size() != 0 || receive_fifo.size() != 0 || !idle) && waited < 200_000) begin
      wait_cycles(1);
      waited++;
    end
    if (waited >= 200_000) begin
      fail($sformatf(
           "%s: did not drain (%0d local, %0d held, %0d remote, %0d on link, %0d received)",
           name,
           local_future.size(),
           local_held.size(),
           remote_future.size(),
           link.size(),
           receive_fifo.size()
           ));
    end
    wait_cycles(8);
    if (count_local_in != count_local_out) begin
      fail($sformatf("%s: %0d local singles in, %0d out", name, count_local_in, count_local_out));
    end
    if (count_remote_sent != count_remote_out + count_remote_late + count_remote_lost) begin
      fail($sformatf(
           "%s: %0d remote sent, %0d out, %0d late, %0d lost",
           name,
           count_remote_sent,
           count_remote_out,
           count_remote_late,
           count_remote_lost
           ));
    end
    if (count_event_single != count_remote_out || count_event_late != count_remote_late) begin
      fail($sformatf(
           "%s: events %0d single %0d late, expected %0d and %0d",
           name,
           count_event_single,
           count_event_late,
           count_remote_out,
           count_remote_late
           ));
    end
    $display(
        "%s: %0d local, %0d remote out, %0d late, %0d lost, %0d gap checks, %0d timeout cycles",
        name, count_local_out, count_remote_out, count_remote_late, count_remote_lost,
        count_checks, count_timeout_cycles);
  endtask

  task automatic clear_counts();
    count_local_in = 0;
    count_local_out = 0;
    count_remote_sent = 0;
    count_remote_lost = 0;
    count_remote_out = 0;
    count_remote_late = 0;
    count_event_single = 0;
    count_event_late = 0;
  endtask

  task automatic random_run(input string name, input logic enable, input logic position,
                            input int unsigned cycles);
    clear_counts();
    start(enable, position, kgl_count_t'($urandom()) << 16 | kgl_count_t'($urandom()));
    generate_on = 1'b1;
    wait_cycles(cycles);
    drain(name);
  endtask

  // Background disturbances of a random run
  logic chaos_on = 1'b0;

  initial begin
    forever begin
      wait_cycles($urandom_range(3000, 500));
      if (chaos_on) begin
        int unsigned kind;
        int unsigned length;
        kind   = $urandom_range(3);
        length = $urandom_range(1500, 20);
        case (kind)
          0: link_stall = 1'b1;
          1: peer_silent = 1'b1;
          2: ready_hold = 1'b1;
          default: release_hold = 1'b1;
        endcase
        wait_cycles(length);
        link_stall   = 1'b0;
        peer_silent  = 1'b0;
        ready_hold   = 1'b0;
        release_hold = 1'b0;
      end
    end
  end

  // Directed stimulus
  task automatic push_local(input kgl_time_t t);
    local_future.push_back(make_single(1'b1, t));
    last_local_time = t;
  endtask

  task automatic push_remote(input kgl_time_t t, input logic lost);
    link_item_t item;
    item.is_single = 1'b1;
    item.lost = lost;
    item.single = make_single(1'b0, t);
    item.progress = '0;
    item.arrival = cycle + 1;
    link.push_back(item);
    count_remote_sent++;
  endtask

  task automatic push_progress(input kgl_time_t p, input logic lost);
    link_item_t item;
    item.is_single = 1'b0;
    item.lost = lost;
    item.single = '0;
    item.progress = p;
    item.arrival = cycle + 1;
    link.push_back(item);
  endtask

  function automatic int find_gap(input kgl_time_t first, input kgl_time_t last);
    for (int i = 0; i < CASC_GAPS; i++) begin
      if (gaps[i].valid && gaps[i].first == first && gaps[i].last == last) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int valid_gaps();
    int count;
    count = 0;
    for (int i = 0; i < CASC_GAPS; i++) begin
      count += gaps[i].valid ? 1 : 0;
    end
    return count;
  endfunction

  // Directed: a silent peer times out, and the time-out gap follows F
  task automatic directed_timeout();
    kgl_time_t bound;
    kgl_time_t t;
    int index;
    clear_counts();
    peer_silent = 1'b1;
    progress_freeze = 1'b1;
    start(1'b1, 1'b0, 48'h0000_1234_0000);
    coinc_cfg.delay = COINC_DELAY_W'(1024);
    bound = stream_bound;
    wait_cycles(8);
    if (!timeout) begin
      fail("time-out: TIMEOUT clear with a silent peer");
    end
    t = local_progress;
    for (int step = 0; step < 40; step++) begin
      t = t + kgl_time_t'($urandom_range(200, 1));
      push_local(t);
      wait_cycles(16);
      index = find_gap(bound, floor_at(now));
      if (index < 0) begin
        index = find_gap(bound, floor_at(now - 1'b1));
      end
      if (index < 0) begin
        fail($sformatf("time-out: no entry [S, F] = [%h, %h]", bound, floor_at(now)));
      end
      if (valid_gaps() != 1) begin
        fail($sformatf("time-out: %0d entries, expected 1", valid_gaps()));
      end
    end

    // Progress returns above F and the entry stays where it was
    push_progress(floor_at(now) + kgl_time_t'(64 * 32), 1'b0);
    wait_cycles(8);
    if (timeout) begin
      fail("time-out: TIMEOUT still set with Pr above F");
    end
    index = -1;
    for (int i = 0; i < CASC_GAPS; i++) begin
      if (gaps[i].valid && gaps[i].first == bound) begin
        index = i;
      end
    end
    if (index < 0) begin
      fail("time-out: entry lost when the time-out ended");
    end else begin
      kgl_gap_t kept;
      kept = gaps[index];
      wait_cycles(60);
      if (gaps[index] != kept) begin
        fail("time-out: entry moved after the time-out ended");
      end
    end
    progress_freeze = 1'b0;
    coinc_cfg.delay = COINC_DELAY_W'(16);
    drain("time-out");
  endtask

  // Directed: a remote single covered by Pr waits behind a stalled ring merge
  // until F passes it, goes late, and its time is a gap (model case 6). Then a
  // single above F waits while a progress packet that covers it arrives, and
  // must not go late (model case 4).
  task automatic directed_late_single();
    kgl_time_t   base;
    kgl_time_t   late_time;
    kgl_time_t   kept_time;
    int unsigned waited;
    clear_counts();
    peer_silent = 1'b1;
    progress_freeze = 1'b1;
    latency_low = 1;
    latency_high = 1;
    start(1'b1, 1'b1, 48'h0000_0000_2000);
    base = local_progress;
    wait_cycles(16);
    late_time = base + kgl_time_t'(128);
    push_local(base + kgl_time_t'(64));
    push_remote(late_time, 1'b0);
    push_progress(base + kgl_time_t'(64 * 30), 1'b0);
    ready_hold = 1'b1;
    waited = 0;
    while (time_before(
        floor_at(now - 1'b1), late_time
    ) && waited < 10_000) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(8);
    if (count_remote_late != 0 || count_remote_out != 0) begin
      fail("late single: the remote single moved while the output was stalled");
    end
    ready_hold = 1'b0;
    wait_cycles(12);
    if (count_remote_late != 1) begin
      fail($sformatf("late single: %0d late drops, expected 1", count_remote_late));
    end
    if (find_gap(late_time, late_time) < 0) begin
      fail("late single: its time is not in the gap table");
    end

    kept_time = floor_at(now) + kgl_time_t'(64 * 40);
    push_local(kept_time - kgl_time_t'(64));
    push_local(kept_time + kgl_time_t'(64));
    push_remote(kept_time, 1'b0);
    push_progress(kept_time + kgl_time_t'(64 * 4), 1'b0);
    ready_hold = 1'b1;
    wait_cycles(40);
    ready_hold = 1'b0;
    wait_cycles(20);
    if (count_remote_late != 1 || count_remote_out != 1) begin
      fail($sformatf(
           "late floor: %0d late and %0d taken, expected 1 and 1",
           count_remote_late,
           count_remote_out
           ));
    end
    progress_freeze = 1'b0;
    latency_low = 10;
    latency_high = 40;
    drain("late single");
  endtask

  // Directed: lost runs open [S, H], and a full table merges into the newest
  task automatic directed_lost_runs();
    kgl_time_t expected_first[5];
    kgl_time_t expected_last [5];
    kgl_time_t t;
    clear_counts();
    peer_silent  = 1'b1;
    latency_low  = 1;
    latency_high = 1;
    start(1'b1, 1'b0, 48'h0000_0000_4000);
    // The time-out entry of the start expires first
    push_progress(floor_at(now) + kgl_time_t'(64 * 60), 1'b0);
    wait_cycles(100);
    if (valid_gaps() != 0) begin
      fail($sformatf("lost runs: %0d entries before the runs", valid_gaps()));
    end
    coinc_cfg.delay = COINC_DELAY_W'(1024);
    push_progress(floor_at(now) + kgl_time_t'(64 * 60), 1'b0);
    wait_cycles(6);
    t = floor_at(now) + kgl_time_t'(64 * 70);
    for (int run = 0; run < 5; run++) begin
      expected_first[run] = stream_bound;
      push_remote(t, 1'b1);
      t = t + kgl_time_t'(64 + 2 * run);
      push_remote(t, 1'b0);
      expected_last[run] = t;
      wait_cycles(8);
      if (run < 4 && find_gap(expected_first[run], expected_last[run]) < 0) begin
        fail($sformatf(
             "lost run %0d: [%h, %h] not in the table", run, expected_first[run], expected_last[run]
             ));
      end
      t = t + kgl_time_t'(64 * 3);
    end
    if (valid_gaps() != 4) begin
      fail($sformatf("lost runs: %0d entries, expected 4", valid_gaps()));
    end
    for (int run = 0; run < 3; run++) begin
      if (find_gap(expected_first[run], expected_last[run]) < 0) begin
        fail($sformatf("lost run %0d gone after the table filled", run));
      end
    end
    if (find_gap(expected_first[3], expected_last[4]) < 0) begin
      fail("lost runs: the fifth gap is not merged into the newest entry");
    end

    // A lost progress packet ends its gap at the horizon top
    begin
      kgl_time_t first;
      kgl_time_t top;
      first = stream_bound;
      push_progress(t, 1'b1);
      push_progress(t + 1'b1, 1'b0);
      wait_cycles(8);
      top = time_before(presented_last, expected_last[4]) ? expected_last[4] : presented_last;
      if (find_gap(
              time_before(first, expected_first[3]) ? first : expected_first[3], top
          ) < 0) begin
        fail("lost progress: [S, horizon top] not merged into the newest entry");
      end
    end
    latency_low  = 10;
    latency_high = 40;
    drain("lost runs");
    // Every entry expires once the ring progress has passed it
    wait_cycles(4 * 1100 + 64 * 4);
    if (valid_gaps() != 0) begin
      fail($sformatf("expiry: %0d entries left", valid_gaps()));
    end
    coinc_cfg.delay = COINC_DELAY_W'(16);
  endtask

  // Directed: a backlog of local singles leaves one every two cycles, in
  // order (model case 9)
  task automatic directed_back_to_back();
    longint unsigned first_out;
    kgl_time_t base;
    clear_counts();
    peer_silent = 1'b1;
    progress_freeze = 1'b1;
    latency_low = 1;
    latency_high = 1;
    start(1'b1, 1'b1, 48'h0000_0000_8000);
    base = local_progress;
    push_progress(horizon_at(now) - 1'b1, 1'b0);
    release_hold = 1'b1;
    ready_hold   = 1'b1;
    wait_cycles(16);
    for (int i = 0; i < 48; i++) begin
      push_local(base + kgl_time_t'(1 + 3 * i));
    end
    release_hold = 1'b0;
    wait_cycles(60);
    if (count_local_in != 48) begin
      fail($sformatf("back to back: %0d of 48 in the hold FIFO", count_local_in));
    end
    ready_hold = 1'b0;
    while (count_local_out == 0) begin
      wait_cycles(1);
    end
    first_out = cycle;
    wait_cycles(2 * 47);
    if (count_local_out != 48) begin
      fail($sformatf("back to back: %0d of 48 out in %0d cycles", count_local_out, cycle - first_out
           ));
    end
    progress_freeze = 1'b0;
    latency_low = 10;
    latency_high = 40;
    drain("back to back");
  endtask

  // Directed: P may cover a single released in the same cycle, and a local
  // single released far below P must still hold the ring progress (model
  // cases 1 and 8)
  task automatic directed_progress_align();
    kgl_time_t base;
    clear_counts();
    peer_silent = 1'b1;
    progress_freeze = 1'b1;
    latency_low = 1;
    latency_high = 1;
    start(1'b1, 1'b0, 48'h0000_0000_9000);
    base = local_progress;
    push_progress(horizon_at(now) - 1'b1, 1'b0);
    wait_cycles(64);
    for (int i = 0; i < 20; i++) begin
      push_local(base + kgl_time_t'(1 + 5 * i));
    end
    progress_freeze = 1'b0;
    progress_eager  = 1'b1;
    release_percent = 30;
    wait_cycles(200);
    if (count_local_out != 20) begin
      fail($sformatf("progress align: %0d of 20 out", count_local_out));
    end
    release_percent = 100;
    progress_eager = 1'b0;
    latency_low = 10;
    latency_high = 40;
    drain("progress align");
  endtask

  // Directed: the floor steps while a remote single near it reaches the head
  // (model case 7), with the time base stepping every cycle
  task automatic directed_late_race();
    clear_counts();
    peer_silent  = 1'b1;
    latency_low  = 1;
    latency_high = 1;
    start(1'b1, 1'b0, 48'h0000_0000_a000);
    time_step = 1;
    for (int offset = -3; offset < 6; offset++) begin
      kgl_time_t t;
      t = floor_at(now) + kgl_time_t'(64 + offset * 16);
      push_remote(t, 1'b0);
      push_progress(t, 1'b0);
      wait_cycles(7 + (offset & 3));
    end
    time_step = 4;
    latency_low = 10;
    latency_high = 40;
    drain("late race");
    if (count_remote_late == 0 || count_remote_out == 0) begin
      fail($sformatf(
           "late race: %0d late and %0d taken, expected some of each",
           count_remote_late,
           count_remote_out
           ));
    end
  endtask

  // Directed: a late head does not pull the ring progress back (model case 2)
  task automatic directed_late_head();
    kgl_time_t base;
    clear_counts();
    peer_silent = 1'b1;
    progress_freeze = 1'b1;
    latency_low = 1;
    latency_high = 1;
    start(1'b1, 1'b1, 48'h0000_0000_b000);
    base = local_progress;
    wait_cycles(64);
    push_local(base + kgl_time_t'(64));
    push_remote(floor_at(now) - kgl_time_t'(64 * 5), 1'b0);
    push_remote(floor_at(now) - kgl_time_t'(64 * 4), 1'b0);
    push_remote(floor_at(now) + kgl_time_t'(64 * 8), 1'b0);
    wait_cycles(40);
    if (count_remote_late != 2 || count_remote_out != 1) begin
      fail(
          $sformatf(
          "late head: %0d late and %0d taken, expected 2 and 1", count_remote_late, count_remote_out
          ));
    end
    progress_freeze = 1'b0;
    latency_low = 10;
    latency_high = 40;
    drain("late head");
  endtask

  // Restart: the time base moves back, the table empties, traffic goes on
  task automatic directed_restart(input kgl_count_t count);
    chaos_on = 1'b0;
    generate_on = 1'b0;
    drain("before restart");
    clear_counts();
    peer_silent = 1'b1;
    wait_cycles(400);
    if (cfg.enable && valid_gaps() == 0) begin
      fail("restart: no gap to clear (silent peer expected to time out)");
    end
    @(negedge clk);
    restart = 1'b1;
    now = count;
    step_phase = 0;
    progress_history.delete();
    local_progress = horizon_at(count) - 1'b1;
    generate_time = horizon_at(count);
    last_local_time = generate_time;
    last_remote_time = generate_time;
    remote_sent_progress = generate_time - 1'b1;
    wait_cycles(SETTLE);
    peer_silent = 1'b0;
    generate_on = 1'b1;
    wait_cycles(6000);
    drain("after restart");
  endtask

  // Enable clear: local singles pass through, with the position ignored
  task automatic disabled_run(input logic position);
    clear_counts();
    start(1'b0, position, kgl_count_t'($urandom()));
    generate_on = 1'b1;
    wait_cycles(10_000);
    drain(position ? "disabled, position 1 set" : "disabled");
  endtask

  // Enable rises and falls between runs without a reset
  task automatic enable_toggle();
    generate_on = 1'b0;
    drain("before enable");
    clear_counts();
    @(negedge clk);
    cfg.enable  = 1'b1;
    generate_on = 1'b1;
    wait_cycles(8000);
    generate_on = 1'b0;
    drain("enable set");
    clear_counts();
    @(negedge clk);
    cfg.enable  = 1'b0;
    generate_on = 1'b1;
    wait_cycles(3000);
    drain("enable cleared");
  endtask

  // Reset in mid-traffic
  task automatic reset_in_traffic();
    clear_counts();
    start(1'b1, 1'b0, kgl_count_t'($urandom()) << 20);
    generate_on = 1'b1;
    wait_cycles(3000 + $urandom_range(200));
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(2);
    rst_n = 1'b1;
    clear_counts();
    local_progress = horizon_at(now) - 1'b1;
    stream_bound = floor_at(now) + 1'b1;
    remote_progress_valid = 1'b0;
    generate_time = horizon_at(now);
    last_local_time = generate_time;
    last_remote_time = generate_time;
    remote_sent_progress = generate_time - 1'b1;
    wait_cycles(SETTLE);
    wait_cycles(5000);
    drain("reset in traffic");
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    for (int i = 0; i < CASC_GAPS; i++) begin
      gaps_previous[i] = '0;
    end

    // Random traffic at both positions
    ready_percent   = 80;
    release_percent = 70;
    random_run("random position 0", 1'b1, 1'b0, 20_000);
    random_run("random position 1", 1'b1, 1'b1, 20_000);

    // Losses, stalls, silence and a lagging or eager merge progress
    loss_percent = 3;
    chaos_on = 1'b1;
    progress_lag = 3;
    random_run("disturbed position 0", 1'b1, 1'b0, 60_000);
    progress_lag   = 0;
    progress_eager = 1'b1;
    random_run("disturbed position 1", 1'b1, 1'b1, 60_000);
    time_step = 1;
    spread = 512;
    random_run("fast time base", 1'b1, 1'($urandom_range(1)), 40_000);
    time_step = 4;
    spread = 64;
    ready_percent = 60;
    random_run("heavy load", 1'b1, 1'($urandom_range(1)), 30_000);
    chaos_on = 1'b0;
    spread = 256;
    ready_percent = 80;

    // Across the wrap of the count
    clear_counts();
    start(1'b1, 1'b1, 48'hFFFF_FFFF_FE00);
    generate_on = 1'b1;
    wait_cycles(8000);
    drain("wrap");

    // Enable clear
    loss_percent = 0;
    disabled_run(1'b0);
    disabled_run(1'b1);
    enable_toggle();

    // Directed cases
    ready_percent   = 100;
    release_percent = 100;
    directed_timeout();
    directed_late_single();
    directed_lost_runs();
    directed_back_to_back();
    directed_progress_align();
    directed_late_race();
    directed_late_head();
    progress_eager = 1'b1;
    clear_counts();
    start(1'b1, 1'b0, 48'h0000_0100_0000);
    generate_on = 1'b1;
    wait_cycles(4000);
    directed_restart(48'h0000_0000_0400);
    progress_eager = 1'b0;
    disabled_run(1'b0);
    directed_restart(kgl_count_t'($urandom()) << 16);
    reset_in_traffic();
    if (failures == 0) begin
      $display("PASS tb_kgl_cascade_ring");
    end
    $finish;
  end

endmodule
