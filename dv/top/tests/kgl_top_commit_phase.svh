// Commits to a locked, running block at every phase of the time base against its tags
if (1) begin : kgl_top_commit_phase
  localparam int TESTED = 2;
  localparam int PHASES = 4;
  localparam int ROUNDS = PHASES + 1;
  localparam int SYNCED_SKEW = 2;
  localparam int COMMITS = 16;
  localparam int RESET_CYCLES = 4;
  localparam int SETTLE_CYCLES = 4000;
  localparam int FIRST_PULSE = 400;
  localparam int COMMIT_SPACING = 400;
  localparam int AFTER_APPLY = 300;
  localparam int FIRST_WRITE = -10;
  localparam int MID_DRAIN = 16;
  localparam int QUIET_INSTANTS = 32;
  localparam int TAIL_INSTANTS = 200;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int HOLDOFF_OFFSET = 'h0C;
  localparam int BASELINE_OFFSET = 'h10;
  localparam int HOLDOFF[2] = '{40, 24};
  localparam int BASELINE[2] = '{3, 2};
  localparam int DRAIN_LOSS_OFFSET = 'h88;
  localparam int STATE_IDLE = 1;
  localparam int STATE_DRAIN = 3;
  localparam int WAIT_LIMIT = 4000;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  // Lane bits by a variable, because every build compiles this test
  int tested = TESTED;
  int seed;
  int commit_address;
  int phase_rounds[PHASES];

  function automatic int tag_zero_after_release();
    longint offset;
    offset = (longint'(u_bench.skew[TESTED]) - longint'(u_bench.quiet_cycles) - 1) % 4;
    return int'(offset < 0 ? offset + 4 : offset);
  endfunction

  // Holds reset until the tested lane's tag 0 will fall in the given phase.
  // The first cycle after reset has phase 0, and its lane values come from
  // the generator cycle after the releasing falling edge.
  task automatic reset_at_phase(input int phase);
    int low;
    u_bench.assert_reset();
    u_bench.restart_quiet();
    low = 0;
    do begin
      @(negedge u_bench.clk);
      low++;
    end while (low < RESET_CYCLES || tag_zero_after_release() != phase);
    u_bench.rst_n = 1'b1;
    u_bench.wait_release();
  endtask

  // Phase of the time base in the cycle that receives the tested lane's tag 0.
  // At a falling edge the model's phase is that of the cycle the next rising
  // edge samples.
  task automatic tag_zero_phase(output int phase);
    do begin
      @(negedge u_bench.clk);
    end while (!u_bench.lane_valid[tested] || u_bench.lane_tag[2*tested+:2] != 2'd0);
    phase = kgl_dpi_phase(u_bench.model);
  endtask

  // Poisson singles on the other blocks, and on the tested block one pulse
  // per commit and one after its apply
  function automatic string traffic();
    string options;
    options = $sformatf("rate=150e3;rate.%0d=0", TESTED);
    for (int commit = 0; commit < COMMITS; commit++) begin
      options = {
        options,
        $sformatf(
            ";pulse=%0d:%0d.3:0.5:0.7:0.5:0.5;pulse=%0d:%0d.6:0.4:0.7:0.3:0.6",
            TESTED,
            FIRST_PULSE + commit * COMMIT_SPACING,
            TESTED,
            FIRST_PULSE + commit * COMMIT_SPACING + AFTER_APPLY
        )
      };
    end
    return options;
  endfunction

  task automatic wait_model_state(input int state, input string what);
    int cycles;
    cycles = 0;
    while (kgl_dpi_state(u_bench.model, TESTED) != state && cycles < WAIT_LIMIT) begin
      @(posedge u_bench.clk);
      cycles++;
    end
    if (cycles == WAIT_LIMIT) begin
      u_bench.error($sformatf("block %0d never reached %s in the model", TESTED, what));
    end
  endtask

  // Status in mid-drain, then status, pending bits and counters of the
  // quiet block, each read compared with the model
  task automatic follow_commit();
    int value;
    wait_model_state(STATE_DRAIN, "drain");
    u_bench.run_instants(MID_DRAIN);
    u_bench.read_register(kgl_seq_counter_address(TESTED, "status"), value);
    wait_model_state(STATE_IDLE, "idle after the apply");
    u_bench.run_instants(QUIET_INSTANTS);
    u_bench.read_register(commit_address, value);
    u_bench.read_register(kgl_seq_counter_address(TESTED, "status"), value);
    u_bench.read_register(kgl_seq_counter_address(TESTED, "drain_loss"), value);
    u_bench.read_register(kgl_seq_counter_address(TESTED, "pileup"), value);
    u_bench.read_register(kgl_seq_counter_address(TESTED, "dead_time"), value);
  endtask

  // Sixteen commits, each written one cycle later against its pulse than the
  // one before, so they meet every position of the write against the step
  // and the lane's instants, and the pulse falls before, at and after the
  // first drain instant
  task automatic round(input int number, input int phase, input bit synced);
    int measured;
    int losses;
    int lost;
    int kept;
    int pulse;
    int offset;
    longint write_cycle;
    string how;

    how = synced ? "after a sync" : "without a sync";
    reset_at_phase(phase);
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    if (synced) begin
      u_bench.pulse_sync();
    end
    tag_zero_phase(measured);
    if (!synced && measured != phase) begin
      u_bench.error($sformatf("round %0d: block %0d receives tag 0 in phase %0d, not %0d", number,
                              TESTED, measured, phase));
    end
    phase_rounds[measured]++;
    u_bench.link.set_profile(LINK_FULL);
    u_bench.run_sequence("run");
    u_bench.start_traffic("poisson_8m", traffic(), seed + number);

    lost = 0;
    kept = 0;
    for (int commit = 0; commit < COMMITS; commit++) begin
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * TESTED + HOLDOFF_OFFSET,
                             HOLDOFF[commit%2], 0);
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * TESTED + BASELINE_OFFSET,
                             BASELINE[commit%2], 0);
      losses = kgl_dpi_counter(u_bench.model, TESTED, DRAIN_LOSS_OFFSET);
      pulse = FIRST_PULSE + commit * COMMIT_SPACING;
      offset = FIRST_WRITE + commit;
      write_cycle = 4 * longint'(pulse) + longint'(offset);
      while (u_bench.traffic_cycles < write_cycle) @(posedge u_bench.clk);
      u_bench.write_register(commit_address, 1 << TESTED, 0);
      follow_commit();
      if (kgl_dpi_counter(u_bench.model, TESTED, DRAIN_LOSS_OFFSET) != losses) begin
        lost++;
      end else begin
        kept++;
      end
    end
    if (lost == 0 || kept == 0) begin
      u_bench.error($sformatf("round %0d: the pulse was lost to %0d drains and kept by %0d",
                              number, lost, kept));
    end

    u_bench.run_instants(TAIL_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.check_identity(1'b0);
    $display("round %0d: tag 0 in phase %0d %s, %0d commits, pulse lost to the drain %0d times, block %0d drain losses %0d, dead time %0d",
             number, measured, how, COMMITS, lost, TESTED,
             u_bench.counter_of(TESTED, "drain_loss"), u_bench.counter_of(TESTED, "dead_time"));
  endtask

  // Four rounds from reset without a sync, one per phase, and one after a
  // sync with the tested lane skewed against the lane the sync follows
  task automatic run();
    if (NUM_BLOCKS <= TESTED) begin
      $display("FAIL tb_kgl_top_commit_phase needs block %0d", TESTED);
      $fatal(1);
    end
    seed = test_seed();
    u_bench.setup(seed, CYCLE_LIMIT);
    commit_address = kgl_seq_global_address("commit");
    for (int number = 0; number < ROUNDS; number++) begin
      if (number == PHASES) begin
        u_bench.skew[TESTED] = SYNCED_SKEW;
      end
      round(number, number % PHASES, number == PHASES);
    end
    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase_rounds[phase] == 0) begin
        u_bench.error($sformatf("no round with tag 0 in phase %0d", phase));
      end
    end
    u_bench.finish("tb_kgl_top_commit_phase");
  endtask
end

task automatic kgl_top_commit_phase_body();
  kgl_top_commit_phase.run();
endtask
