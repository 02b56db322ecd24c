// Dead time of a drain by instants whose lane loses its lock in the drain and locks again before the apply
if (1) begin : kgl_top_drain_relock_early
  // The block of kgl_top_relock, whose round end this test shares
  localparam int RELOCKED = 6;
  localparam int PHASES = 4;
  localparam int FIRST_SKEW = 3;
  localparam int SETTLE_CYCLES = 4000;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  // Cases, in cycles from t0(n), the cycle of channel 0 of the first drain
  // instant: every loss from 4 to 15 with a relock on every tag 0 after it up
  // to 24, then losses later in the drain, the last with its relock on the
  // sample that meets the clear
  localparam int EARLY_FIRST = 4;
  localparam int EARLY_LAST = 15;
  localparam int EARLY_RELOCK_LAST = 24;
  localparam int LATE_CASES = 5;
  localparam int LATE_LOSS[LATE_CASES] = '{40, 61, 99, 118, 118};
  localparam int LATE_RELOCK[LATE_CASES] = '{48, 64, 108, 124, 128};

  // Drain by instants from n, in cycles from t0(n)
  localparam longint INSTANT = 4;
  localparam int DRAIN_INSTANTS = 32;
  localparam longint LAST_CHANNEL3 = 127;
  localparam longint LAST_STEP = 124;
  localparam longint CLEAR_DONE = 130;
  localparam int STATE_DRAIN = 3;
  localparam int DEAD_TIME_OFFSET = 'hA4;

  // Lane bits by a variable, because every build compiles this test and the
  // smallest has no block 6
  int relocked = RELOCKED;
  int seed;
  int commit_address;
  int index;
  int tag_phase;
  int failed_cases;
  int phase_cases[PHASES];
  int rtl_dead;
  int model_dead;

  // The cycle that the next rising edge samples, seen from a falling edge
  function automatic longint next_cycle();
    return longint'(u_bench.cycle) + 1;
  endfunction

  function automatic bit tag_zero();
    return u_bench.lane_valid[relocked] && u_bench.lane_tag[2*relocked+:2] == 2'd0;
  endfunction

  function automatic int model_dead_time();
    return kgl_dpi_counter(u_bench.model, RELOCKED, DEAD_TIME_OFFSET);
  endfunction

  // Drain instants that complete before the loss or have their channel 3 by
  // t0(n) + 127 after the relock, and the steps that the caller counted
  function automatic int rule_dead_time(longint loss, longint relock, int steps);
    int dead = steps;
    for (int k = 0; k < DRAIN_INSTANTS; k++) begin
      if (INSTANT * k + 3 < loss || (INSTANT * k >= relock && INSTANT * k + 3 <= LAST_CHANNEL3)) begin
        dead++;
      end
    end
    return dead;
  endfunction

  // A commit to the idle block, then the lane held from the loss to the
  // relock. The lane is valid low in the loss cycle and on every tag 0 up to
  // the relock, so it locks again exactly there.
  task automatic drain_case(longint loss, longint relock);
    int ticket;
    int rtl_error;
    int rtl_data;
    int model_error;
    int model_data;
    int phase;
    int previous_phase = -1;
    int steps = 0;
    int dead_before = 0;
    int dead_drain;
    int expected;
    longint written = -1;
    longint start = -1;
    longint t0 = -1;
    longint now;

    ticket = u_bench.apb_post(ACCESS_WRITE, commit_address, 1 << RELOCKED, STROBE_ALL);
    forever begin
      @(negedge u_bench.clk);
      now   = next_cycle();
      phase = kgl_dpi_phase(u_bench.model);
      if (written < 0 && u_bench.apb_completed > ticket) begin
        written = longint'(u_bench.apb_cycle(ticket));
      end

      // the start step S, and t0(n), the first tag 0 from S on
      if (written >= 0 && start < 0 && now > written && phase == 0 && previous_phase == 3) begin
        start = now;
      end
      if (start >= 0 && t0 < 0 && tag_zero()) begin
        t0 = now;
        dead_before = model_dead_time();
      end

      if (t0 >= 0) begin
        if (now == t0 + INSTANT && kgl_dpi_state(u_bench.model, RELOCKED) != STATE_DRAIN) begin
          u_bench.error($sformatf("case %0d: the model does not drain from the instant at cycle %0d",
                                  index, t0));
        end
        if (now > t0 + loss && now <= t0 + relock && now <= t0 + LAST_STEP && phase == 0 &&
            previous_phase == 3) begin
          steps++;
        end
        if (now == t0 + loss || (now > t0 + loss && now < t0 + relock && tag_zero())) begin
          u_bench.lane_valid[relocked] = 1'b0;
        end
        if (now == t0 + CLEAR_DONE) begin
          dead_drain = model_dead_time() - dead_before;
          break;
        end
      end
      previous_phase = phase;
    end
    u_bench.apb_wait(ticket, rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_WRITE, commit_address, 1 << RELOCKED, 0, 0, rtl_error, rtl_data,
                         model_error, model_data);

    expected = rule_dead_time(loss, relock, steps);
    if (dead_drain != expected) begin
      u_bench.error($sformatf("case %0d: the model's drain counts %0d dead instants, the specification %0d",
                              index, dead_drain, expected));
    end

    // DEAD_TIME and the other counters of the quiet block against the model
    kgl_top_relock.finish_round(index);
    if (kgl_top_relock.value - rtl_dead != kgl_top_relock.dead_after - model_dead) begin
      failed_cases++;
    end
    $display("case %0d: tag 0 in phase %0d, loss in t0 + %0d, relock in t0 + %0d, drain %0d dead (%0d steps), DEAD_TIME up %0d (model %0d)",
             index, tag_phase, loss, relock, dead_drain, steps,
             kgl_top_relock.value - rtl_dead, kgl_top_relock.dead_after - model_dead);
    rtl_dead = kgl_top_relock.value;
    model_dead = kgl_top_relock.dead_after;
    index++;
  endtask

  // Phase of the time base in the cycles that receive the lane's tag 0
  task automatic tag_zero_phase(output int phase);
    do @(negedge u_bench.clk); while (!tag_zero());
    phase = kgl_dpi_phase(u_bench.model);
  endtask

  task automatic run();
    seed = test_seed();
    u_bench.skew[RELOCKED] = FIRST_SKEW;
    u_bench.setup(seed, CYCLE_LIMIT);
    commit_address = kgl_seq_global_address("commit");
    u_bench.reset_chip(4);
    u_bench.wait_release();

    void'(kgl_seq_set("mask", 1 << RELOCKED));
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.pulse_sync();
    u_bench.link.set_profile(LINK_10G);
    u_bench.run_sequence("run");

    // A new skew restarts the quiet lanes, and the lane locks again and settles
    for (int round = 0; round < PHASES; round++) begin
      if (round > 0) begin
        u_bench.skew[RELOCKED] = (FIRST_SKEW + round) % PHASES;
        u_bench.restart_quiet();
      end
      kgl_top_relock.finish_round(index);
      rtl_dead   = kgl_top_relock.value;
      model_dead = kgl_top_relock.dead_after;
      tag_zero_phase(tag_phase);
      phase_cases[tag_phase]++;

      for (int loss = EARLY_FIRST; loss <= EARLY_LAST; loss++) begin
        for (int relock = (loss / 4 + 1) * 4; relock <= EARLY_RELOCK_LAST; relock += 4) begin
          drain_case(longint'(loss), longint'(relock));
        end
      end
      for (int late = 0; late < LATE_CASES; late++) begin
        drain_case(longint'(LATE_LOSS[late]), longint'(LATE_RELOCK[late]));
      end
    end
    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase_cases[phase] == 0) u_bench.error($sformatf("no cases with tag 0 in phase %0d", phase));
    end
    $display("%0d cases, %0d with DEAD_TIME apart from the model", index, failed_cases);

    u_bench.drain_and_check();
    u_bench.check_identity(1'b1);
    u_bench.finish("tb_kgl_top_drain_relock_early");
  endtask
end

task automatic kgl_top_drain_relock_early_body();
  kgl_top_drain_relock_early.run();
endtask
