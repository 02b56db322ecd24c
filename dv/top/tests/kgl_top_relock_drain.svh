// Relocked drains by the time base, with the run bit changing and an instant cut by the apply, and a second commit after a drain by instants
if (1) begin : kgl_top_relock_drain
  localparam int RELOCKED = 6;
  localparam int ROUNDS = 6;
  localparam int FRAME_PERIOD = 64;
  localparam int SETTLE_CYCLES = 4000;
  localparam longint INSTANT = 4;
  localparam longint DRAIN_STEPS = 32;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int HOLDOFF_OFFSET = 'h0C;
  localparam int BASELINE_OFFSET = 'h10;
  localparam int HOLDOFF[2] = '{40, 24};
  localparam int BASELINE[2] = '{3, 2};
  localparam int ACCEPTED_OFFSET = 'h80;
  localparam int DRAIN_LOSS_OFFSET = 'h88;
  localparam int CTRL_RUN = 1;
  localparam int STATE_IDLE = 1;
  localparam int STATE_DRAIN = 3;
  localparam longint unsigned CYCLE_LIMIT = 3_000_000;

  // Round kinds: a pulse on the instant that holds the apply cycle, or on
  // the one before; the run bit clear for two instants of the relocked
  // drain, then the lock kept or lost again; a second commit with a pulse on
  // its first drain instant, or on the instant before
  localparam int CUT = 0;
  localparam int BEFORE_CUT = 1;
  localparam int RUN_CLEAR = 2;
  localparam int RUN_CLEAR_LOST = 3;
  localparam int SECOND_LOSS = 4;
  localparam int SECOND_HIT = 5;
  localparam int DRAIN_LOSSES[ROUNDS] = '{1, 2, 0, 0, 1, 0};

  // Traffic instants of the pair bursts on blocks 8 to 15, so that singles
  // of other blocks wait in the merge at every start. A round with a second
  // commit gets a second burst. The generator takes at most eight bursts.
  localparam int FIRST_BURST = 400;
  localparam int ROUND_SPACING = 1000;
  localparam int SECOND_BURST = 150;
  localparam int BURST_PAIRS = 4;
  localparam int BURST_FIRST_BLOCK = 8;
  localparam int BURST_WAIT = 24;

  // Lane script, in instants
  localparam int UNLOCK_LEAD = 12;
  localparam int COMMIT_LEAD = 8;
  localparam longint RUN_CLEAR_AFTER = 4;
  localparam longint RUN_CLEAR_INSTANTS = 2;
  localparam longint LOSS_AFTER = 12;
  localparam longint LOSS_SLOT = 1;
  localparam longint BACK_AFTER_APPLY = 2;
  localparam int SECOND_COMMIT_AFTER = 8;
  localparam longint DECIDE_BEHIND = 5;
  localparam int TAIL_INSTANTS = 1000;

  // A step with an exponential tail, split evenly over the four channels, so
  // its arrival is the instant of the step
  localparam longint PULSE_INSTANTS = 40;
  localparam real PULSE_AMPLITUDE = 3000.0;
  localparam real PULSE_DECAY = 4.5;

  // Lane bits by a variable, because every build compiles this test and the
  // smallest has no block 6
  int relocked = RELOCKED;
  int seed;
  int commit_address;
  int ctrl_address;
  int ctrl_value;
  int rtl_error;
  int rtl_data;
  int model_error;
  int model_data;
  int losses_before;
  int code_max;
  int round_instant;
  longint boundary;
  longint start_count;
  longint start_cycle;
  longint pulse_first;
  string traffic;

  // The cycle that the next rising edge samples, seen from a falling edge
  function automatic longint next_cycle();
    return longint'(u_bench.cycle) + 1;
  endfunction

  function automatic int lane_tag();
    return int'(u_bench.lane_tag[2*relocked+:2]);
  endfunction

  // First tag-0 cycle at or after at, for a lane with a tag 0 in cycle reference
  function automatic longint tag0_from(longint at, longint reference);
    return at + (((reference - at) % INSTANT) + INSTANT) % INSTANT;
  endfunction

  // Adds the pulse that starts in cycle first to the lane sample of the next cycle
  function automatic void add_pulse(longint first);
    longint now = next_cycle();
    int level;
    int sample;
    if (first < 0 || now < first || now >= first + INSTANT * PULSE_INSTANTS) return;
    level = int'(PULSE_AMPLITUDE / 4.0 * $exp(-real'((now - first) / INSTANT) / PULSE_DECAY));
    sample = int'(u_bench.lane_sample[relocked*SAMPLE_WIDTH+:SAMPLE_WIDTH]) + level;
    if (sample > code_max) sample = code_max;
    u_bench.lane_sample[relocked*SAMPLE_WIDTH+:SAMPLE_WIDTH] = SAMPLE_WIDTH'(sample);
  endfunction

  // Waits for the falling edge before the first cycle with the given count,
  // and returns that cycle
  task automatic wait_count(longint count, output longint at);
    while (kgl_dpi_count(u_bench.model) != count) @(negedge u_bench.clk);
    at = next_cycle();
  endtask

  function automatic bit singles_in_flight();
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (b != RELOCKED && kgl_dpi_counter(u_bench.model, b, ACCEPTED_OFFSET) >
          u_bench.singles_delivered[b]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic write_shadow(int round);
    u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * RELOCKED + HOLDOFF_OFFSET, HOLDOFF[round%2], 0);
    u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * RELOCKED + BASELINE_OFFSET, BASELINE[round%2],
                           0);
  endtask

  // A commit written while the lane is held invalid, which locks again on
  // its first tag 0 from the step after the start, then the pulse, the run
  // bit or the second lock loss of the round, cycle by cycle
  task automatic relock_round(int round, int kind);
    longint relock = -1;
    longint apply = -1;
    longint clear_post = -1;
    longint set_post = -1;
    longint loss = -1;
    longint back = -1;
    longint now;
    longint count;
    int commit_ticket = -1;
    int clear_ticket = -1;
    int set_ticket = -1;
    int run;
    start_cycle = -1;
    pulse_first = -1;

    kgl_top_relock.boundary_step(boundary);
    start_count = boundary + longint'(FRAME_PERIOD);
    while (kgl_dpi_count(u_bench.model) < start_count - longint'(UNLOCK_LEAD)) begin
      @(negedge u_bench.clk);
    end
    forever begin
      now = next_cycle();
      count = kgl_dpi_count(u_bench.model);
      if (count == start_count - longint'(COMMIT_LEAD) && commit_ticket < 0) begin
        commit_ticket = u_bench.apb_post(ACCESS_WRITE, commit_address, 1 << RELOCKED, STROBE_ALL);
      end
      if (count == start_count && start_cycle < 0) begin
        start_cycle = now;
        if (!singles_in_flight()) u_bench.error($sformatf("round %0d: no single in flight", round));
      end

      // held invalid up to the relock, then the plan of the round
      if (relock < 0) begin
        if (count > start_count && lane_tag() == 0 && u_bench.lane_valid[relocked]) begin
          relock = now;
          apply = start_cycle + INSTANT * DRAIN_STEPS;
          case (kind)
            CUT: pulse_first = tag0_from(apply - (INSTANT - 1), relock);
            BEFORE_CUT: pulse_first = tag0_from(apply - (INSTANT - 1), relock) - INSTANT;
            default: clear_post = relock + INSTANT * RUN_CLEAR_AFTER;
          endcase
          if (kind == RUN_CLEAR_LOST) begin
            loss = relock + INSTANT * LOSS_AFTER + LOSS_SLOT;
            back = apply + INSTANT * BACK_AFTER_APPLY;
          end
        end else begin
          u_bench.lane_valid[relocked] = 1'b0;
        end
      end

      // the run bit clear from the next tag 0 after the write, for two instants
      if (now == clear_post) begin
        clear_ticket = u_bench.apb_post(ACCESS_WRITE, ctrl_address, ctrl_value & ~CTRL_RUN,
                                        STROBE_ALL);
      end
      void'(kgl_dpi_apb_read(u_bench.model, ctrl_address, run));
      if (clear_ticket >= 0 && pulse_first < 0 && (run & CTRL_RUN) == 0) begin
        pulse_first = tag0_from(now, relock);
        set_post = pulse_first + INSTANT * RUN_CLEAR_INSTANTS;
      end
      if (now == set_post) begin
        set_ticket = u_bench.apb_post(ACCESS_WRITE, ctrl_address, ctrl_value, STROBE_ALL);
      end

      if (loss >= 0 && now >= loss && now < back) u_bench.lane_valid[relocked] = 1'b0;
      add_pulse(pulse_first);
      if (pulse_first >= 0 && now >= pulse_first + INSTANT * PULSE_INSTANTS && now > back &&
          now > apply && (kind < RUN_CLEAR || set_ticket >= 0)) begin
        break;
      end
      @(negedge u_bench.clk);
    end

    u_bench.apb_wait(commit_ticket, rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_WRITE, commit_address, 1 << RELOCKED, 0, 0, rtl_error, rtl_data,
                         model_error, model_data);
    if (clear_ticket >= 0) begin
      u_bench.apb_wait(clear_ticket, rtl_error, rtl_data, model_error, model_data);
      u_bench.check_access(ACCESS_WRITE, ctrl_address, ctrl_value & ~CTRL_RUN, 0, 0, rtl_error,
                           rtl_data, model_error, model_data);
      u_bench.apb_wait(set_ticket, rtl_error, rtl_data, model_error, model_data);
      u_bench.check_access(ACCESS_WRITE, ctrl_address, ctrl_value, 0, 0, rtl_error, rtl_data,
                           model_error, model_data);
    end
    $display("round %0d: start step in cycle %0d, relock in cycle %0d, apply in cycle %0d, pulse from cycle %0d",
             round, start_cycle, relock, apply, pulse_first);
  endtask

  // A commit to the locked, idle block, a second one written inside its drain
  // and a shadow change after its apply. The second is taken at the first
  // boundary whose deciding instant n comes 5 or more instants after the
  // first idle instant, and the pulse goes on n or on n - 1.
  task automatic second_round(int round, int kind);
    longint idle_first = -1;
    longint boundary_cycle;
    longint decide;
    longint now;
    start_cycle = -1;
    pulse_first = -1;

    kgl_top_relock.boundary_step(boundary);
    start_count = boundary + longint'(FRAME_PERIOD);
    while (kgl_dpi_count(u_bench.model) < start_count - longint'(COMMIT_LEAD)) begin
      @(negedge u_bench.clk);
    end
    u_bench.write_register(commit_address, 1 << RELOCKED, 0);
    wait_count(start_count, start_cycle);
    if (!singles_in_flight()) u_bench.error($sformatf("round %0d: no single in flight", round));
    while (kgl_dpi_state(u_bench.model, RELOCKED) != STATE_DRAIN) @(negedge u_bench.clk);
    u_bench.run_instants(SECOND_COMMIT_AFTER);
    u_bench.write_register(commit_address, 1 << RELOCKED, 0);
    while (kgl_dpi_state(u_bench.model, RELOCKED) == STATE_DRAIN) @(negedge u_bench.clk);
    write_shadow(round);

    // the model turns idle after the last settle instant, so the next tag 0 starts I
    while (kgl_dpi_state(u_bench.model, RELOCKED) != STATE_IDLE) @(negedge u_bench.clk);
    while (lane_tag() != 0) @(negedge u_bench.clk);
    idle_first = next_cycle();
    boundary_cycle = start_cycle;
    do begin
      boundary_cycle += INSTANT * longint'(FRAME_PERIOD);
      decide = tag0_from(boundary_cycle, idle_first);
    end while (decide - INSTANT * DECIDE_BEHIND < idle_first);
    pulse_first = (kind == SECOND_HIT) ? decide - INSTANT : decide;
    if (pulse_first <= next_cycle()) u_bench.error($sformatf("round %0d: pulse placed too late", round));
    do begin
      now = next_cycle();
      if (now == pulse_first && !singles_in_flight()) begin
        u_bench.error($sformatf("round %0d: no single in flight", round));
      end
      add_pulse(pulse_first);
      @(negedge u_bench.clk);
    end while (now < pulse_first + INSTANT * PULSE_INSTANTS);
    $display("round %0d: first start step in cycle %0d, first idle instant from cycle %0d, deciding instant of the second commit from cycle %0d",
             round, start_cycle, idle_first, decide);
  endtask

  // The round ends as those of kgl_top_relock, and the intended outcome must
  // appear in the model
  task automatic finish_round(int round);
    int losses;
    kgl_top_relock.finish_round(round);
    losses = kgl_dpi_counter(u_bench.model, RELOCKED, DRAIN_LOSS_OFFSET) - losses_before;
    if (losses != DRAIN_LOSSES[round]) begin
      u_bench.error($sformatf("round %0d: the model counts %0d drain losses, the specification %0d",
                              round, losses, DRAIN_LOSSES[round]));
    end
    $display("round %0d: dead time %0d (model %0d), tag errors %0d, drain losses %0d", round,
             kgl_top_relock.value, kgl_top_relock.dead_after, kgl_top_relock.tag_errors,
             kgl_top_relock.drain_losses);
  endtask

  task automatic run();
    seed = test_seed();

    // The relocked lane's tag 0 falls one or three cycles after each step
    u_bench.skew[RELOCKED] = (seed % 2 == 1) ? 1 : 3;
    u_bench.setup(seed, CYCLE_LIMIT);
    code_max = (1 << SAMPLE_WIDTH) - 1;
    commit_address = kgl_seq_global_address("commit");
    ctrl_address = kgl_seq_global_address("ctrl");
    u_bench.reset_chip(4);
    u_bench.wait_release();

    void'(kgl_seq_set("frame_period", FRAME_PERIOD));
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.pulse_sync();
    u_bench.link.set_profile(LINK_10G);
    u_bench.run_sequence("run");
    void'(kgl_dpi_apb_read(u_bench.model, ctrl_address, ctrl_value));

    // Pair bursts only, so no pulse of another block meets a stretch with the run bit clear
    traffic = "rate=0;pair_rate=0";
    for (int round = 0; round < ROUNDS; round++) begin
      round_instant = FIRST_BURST + round * ROUND_SPACING;
      traffic = {
        traffic,
        $sformatf(";pair_burst=%0d:%0d:0.5:%0d", round_instant, BURST_PAIRS, BURST_FIRST_BLOCK)
      };
      if (round >= SECOND_LOSS) begin
        traffic = {
          traffic,
          $sformatf(
              ";pair_burst=%0d:%0d:0.5:%0d",
              round_instant + SECOND_BURST,
              BURST_PAIRS,
              BURST_FIRST_BLOCK
          )
        };
      end
    end
    u_bench.start_traffic("b2b_pairs", traffic, seed);

    for (int round = 0; round < ROUNDS; round++) begin
      round_instant = FIRST_BURST + round * ROUND_SPACING + BURST_WAIT;
      while (u_bench.traffic_cycles < INSTANT * longint'(round_instant)) @(negedge u_bench.clk);
      losses_before = kgl_dpi_counter(u_bench.model, RELOCKED, DRAIN_LOSS_OFFSET);
      if (round < SECOND_LOSS) begin
        write_shadow(round);
        relock_round(round, round);
      end else begin
        second_round(round, round);
      end
      finish_round(round);
    end

    u_bench.run_instants(TAIL_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    u_bench.reconcile_singles(u_bench.all_blocks());

    // The relocked block's own pulses are not in the generator's list
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      longint total = 0;
      if (b == RELOCKED) continue;
      for (int i = 0; i < u_bench.OUTCOME_COUNTERS; i++) begin
        total += longint'(unsigned'(u_bench.counter_of(b, u_bench.outcome_name(i))));
      end
      if (total != u_bench.injected[b]) begin
        u_bench.error($sformatf("block %0d: %0d pulses injected, outcome counters sum to %0d", b,
                                u_bench.injected[b], total));
      end
    end
    u_bench.finish("tb_kgl_top_relock_drain");
  endtask
end

task automatic kgl_top_relock_drain_body();
  kgl_top_relock_drain.run();
endtask
