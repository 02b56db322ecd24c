// Fault and loss counters of every block against the model, read mid-run and at the end
if (1) begin : kgl_top_counters
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int ENABLED_MASK = 'h0FFF;
  localparam int SNAPSHOT_MASK = (1 << 0) | (1 << 1) | (1 << 2) | (1 << 4) | (1 << 11);
  localparam int TABLE_MASK = (1 << 8) | (1 << 9) | (1 << 10);
  localparam int INVALID_MASK = (1 << 7) | (1 << 8);
  localparam int QUIET_MASK = (1 << 3) | (1 << 4) | (1 << 5);
  localparam int TAG_ERROR_BLOCK = 2;
  localparam int STUCK_BLOCK = 6;
  localparam int STUCK_MASK = QUIET_MASK | (1 << STUCK_BLOCK);
  localparam int COMMIT_MASK = (1 << 1) | (1 << 5) | (1 << STUCK_BLOCK);
  localparam int STUCK_CHANNEL = 2;
  localparam int STUCK_CODE = 500;
  localparam int STUCK_INSTANT = 2000;
  localparam int TAG_ERROR_CYCLE = 4 * 3000 + 1;
  localparam int RETUNED_BLOCK = 5;
  localparam int RETUNED_LIMIT = 60;
  localparam int CHANNEL_THRESHOLD = 64;

  // Double MWD without the second decay correction gives a bipolar response,
  // and the trapezoid is placed across both lobes. The sign of the energy
  // sum then follows the phase of the pulse against the samples. About four
  // hits in five of block 7 and one in three of block 8 fall at or below 0.
  localparam int MOSTLY_INVALID_BLOCK = 7;
  localparam int MOSTLY_INVALID_GAP = 4;
  localparam int MIXED_BLOCK = 8;
  localparam int MIXED_GAP = 3;
  localparam int MIXED_LENGTH = 17;
  localparam int DISABLED_RESIDUE = 2;

  localparam int SETTLE_CYCLES = 4000;
  localparam int PHASE_INSTANTS = 16_000;
  localparam int COMMIT_INSTANTS = 7000;
  localparam longint unsigned STALL_PERIOD = 40_000;
  localparam longint unsigned STALL_LENGTH = 20_000;
  localparam longint unsigned CYCLE_LIMIT = 3_000_000;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int STUCK_LIMIT_OFFSET = 'h18;
  localparam int SNAPSHOT_OFFSET = 'h28;
  localparam int SNAPSHOT_PRE = 4;
  localparam int SNAPSHOT_POST = 28;

  int seed;
  int commit_address;

  function automatic int stuck_limit(input int block);
    case (block)
      3: return 40;
      4: return 90;
      5: return 200;
      6: return 100;
      default: return 0;
    endcase
  endfunction

  function automatic bit in_mask(input int mask, input int block);
    return ((mask >> block) & 1) != 0;
  endfunction

  // Generator options of one phase. Every lane carries pulses, the disabled
  // blocks included. Three pulses in ten have three times full scale, so the
  // channels nearest the light spot clip. A clipped pulse can hide the next
  // arrival for longer than the pulse-pair resolution, so this test does not
  // check the pulse identity.
  function automatic string traffic();
    string options;
    options = "overrange=0.3:3.0";
    for (int b = 0; b < BLOCKS; b++) begin
      options = {options, $sformatf(";rate.%0d=%0d", b, 250_000 + 50_000 * b)};
      if (in_mask(QUIET_MASK, b)) begin
        options = {options, $sformatf(";sigma.%0d=0", b)};
      end
    end
    options = {
      options,
      $sformatf(
          ";stuck=%0d:%0d:%0d:%0d;tag_error=%0d:%0d:drop",
          STUCK_BLOCK,
          STUCK_CHANNEL,
          STUCK_INSTANT,
          STUCK_CODE,
          TAG_ERROR_BLOCK,
          TAG_ERROR_CYCLE
      )
    };
    return options;
  endfunction

  function automatic void configure();
    void'(kgl_seq_set("mask", ENABLED_MASK));
    void'(kgl_seq_set("prompt", 0));
    void'(kgl_seq_set("delayed", 0));
    void'(kgl_seq_set("run_snapshot", 1));
    void'(kgl_seq_set("channel_threshold", CHANNEL_THRESHOLD));
    void'(kgl_seq_set("disabled_crystal", DISABLED_RESIDUE));
    for (int b = 0; b < BLOCKS; b++) begin
      void'(kgl_seq_set_block(b, "snapshot", int'(in_mask(SNAPSHOT_MASK, b))));
      void'(kgl_seq_set_block(b, "bypass", int'(!in_mask(TABLE_MASK, b))));
      void'(kgl_seq_set_block(b, "stuck_limit", stuck_limit(b)));
      if (in_mask(INVALID_MASK, b)) begin
        void'(kgl_seq_set_block(b, "double", 1));
        void'(kgl_seq_set_block(b, "inv_tau2", 0));
      end
    end
    void'(kgl_seq_set_block(MOSTLY_INVALID_BLOCK, "gap", MOSTLY_INVALID_GAP));
    void'(kgl_seq_set_block(MIXED_BLOCK, "gap", MIXED_GAP));
    void'(kgl_seq_set_block(MIXED_BLOCK, "trap_length", MIXED_LENGTH));
  endfunction

  // Long snapshots, so that a link stall fills the packet buffer of every snapshot block
  task automatic write_snapshot_settings();
    for (int b = 0; b < BLOCKS; b++) begin
      if (in_mask(SNAPSHOT_MASK, b)) begin
        u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * b + SNAPSHOT_OFFSET,
                               (SNAPSHOT_POST << 8) | SNAPSHOT_PRE, 0);
      end
    end
  endtask

  // With the stream drained, an expected snapshot or singles-list entry that
  // the sink has not seen was dropped. The model predicts its own snapshot
  // drops, and the rest must be the entries missing from the stream.
  function automatic void check_output_drops(input string when);
    for (int b = 0; b < BLOCKS; b++) begin
      int snapshots_missing;
      int singles_missing;
      snapshots_missing = kgl_dpi_check_skipped(u_bench.model, CLASS_SNAPSHOT, b) -
          u_bench.snapshot_skip_base[b] + kgl_dpi_expect_count(u_bench.model, CLASS_SNAPSHOT, b);
      singles_missing = kgl_dpi_check_skipped(u_bench.model, CLASS_SINGLES, b) -
          u_bench.singles_skip_base[b] + kgl_dpi_expect_count(u_bench.model, CLASS_SINGLES, b);
      if (u_bench.counter_of(
              b, "snapshot_drop"
          ) != u_bench.model_counter_of(
              b, "snapshot_drop"
          ) + snapshots_missing) begin
        u_bench.error($sformatf(
                      "%s: block %0d SNAPSHOT_DROP %0d, the model drops %0d and %0d are missing",
                      when,
                      b,
                      u_bench.counter_of(
                          b, "snapshot_drop"
                      ),
                      u_bench.model_counter_of(
                          b, "snapshot_drop"
                      ),
                      snapshots_missing
                      ));
      end
      if (u_bench.counter_of(
              b, "accepted"
          ) != u_bench.singles_delivered[b] + u_bench.counter_of(
              b, "singles_list_drop"
          )) begin
        u_bench.error($sformatf(
                      "%s: block %0d ACCEPTED %0d, delivered %0d plus SINGLES_LIST_DROP %0d",
                      when,
                      b,
                      u_bench.counter_of(
                          b, "accepted"
                      ),
                      u_bench.singles_delivered[b],
                      u_bench.counter_of(
                          b, "singles_list_drop"
                      )
                      ));
      end
      if (u_bench.stream_errors == 0 && singles_missing != u_bench.counter_of(
              b, "singles_list_drop"
          )) begin
        u_bench.error($sformatf(
                      "%s: block %0d SINGLES_LIST_DROP %0d, %0d entries missing from the stream",
                      when,
                      b,
                      u_bench.counter_of(
                          b, "singles_list_drop"
                      ),
                      singles_missing
                      ));
      end
    end
  endfunction

  // Every planted event must have happened, or the comparison proves little
  function automatic void require(input int mask, input string name);
    for (int b = 0; b < BLOCKS; b++) begin
      if (in_mask(mask, b) && u_bench.counter_of(b, name) == 0) begin
        u_bench.error($sformatf("block %0d: no %s event was produced", b, name));
      end
    end
  endfunction

  function automatic void report(input string when);
    $display("%s: block accepted overrange stuck invalid disabled snapdrop listdrop drain tag",
             when);
    for (int b = 0; b < BLOCKS; b++) begin
      $display("%s: %5d %8d %9d %5d %7d %8d %8d %8d %5d %3d", when, b, u_bench.counter_of(
               b, "accepted"), u_bench.counter_of(b, "overrange"), u_bench.counter_of(
               b, "stuck_events"), u_bench.counter_of(b, "invalid_energy"), u_bench.counter_of(
               b, "disabled_crystal"), u_bench.counter_of(b, "snapshot_drop"), u_bench.counter_of(
               b, "singles_list_drop"), u_bench.counter_of(b, "drain_loss"), u_bench.counter_of(
               b, "tag_errors"));
    end
  endfunction

  // Distinct per-block counts, so that a count landing on the wrong block shows
  function automatic void require_distinct(input int mask, input string name);
    for (int b = 0; b < BLOCKS; b++) begin
      for (int other = b + 1; other < BLOCKS; other++) begin
        if (in_mask(
                mask, b
            ) && in_mask(
                mask, other
            ) && u_bench.counter_of(
                b, name
            ) == u_bench.counter_of(
                other, name
            )) begin
          u_bench.error($sformatf(
                        "blocks %0d and %0d have the same %s count %0d",
                        b,
                        other,
                        name,
                        u_bench.counter_of(
                            b, name
                        )
                        ));
        end
      end
    end
  endfunction

  task automatic read_counters(input string when);
    u_bench.register_value.delete();
    u_bench.model_value.delete();
    u_bench.run_sequence("counters");
    check_output_drops(when);
    report(when);
  endtask

  task automatic run();
    seed = test_seed();
    u_bench.setup(seed, CYCLE_LIMIT);
    commit_address = kgl_seq_global_address("commit");
    u_bench.reset_chip(4);
    u_bench.wait_release();

    // Tables of the blocks that look up crystals, then every enabled block
    configure();
    void'(kgl_seq_set("mask", TABLE_MASK));
    u_bench.run_sequence("tables");
    void'(kgl_seq_set("mask", ENABLED_MASK));
    u_bench.run_sequence("coinc");
    write_snapshot_settings();
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.link.stall_period = STALL_PERIOD;
    u_bench.link.stall_length = STALL_LENGTH;
    u_bench.link.set_profile(LINK_STALL);
    u_bench.run_sequence("run");

    // First phase, then every counter while the run is still set
    u_bench.start_traffic("poisson_8m", traffic(), seed);
    u_bench.run_instants(PHASE_INSTANTS);
    u_bench.stop_traffic();
    u_bench.wait_idle();
    u_bench.wait_stream_quiet();
    read_counters("mid-run");

    // Second phase with a commit in flight on three blocks, one of them with a
    // new stuck limit. Block 6 never leaves settle after its apply, because
    // its stuck channel keeps y above THRESH and no baseline window is good,
    // so its later arrivals are drain losses.
    u_bench.start_traffic("poisson_8m", traffic(), seed + 1000);
    u_bench.run_instants(COMMIT_INSTANTS);
    u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * RETUNED_BLOCK + STUCK_LIMIT_OFFSET,
                           RETUNED_LIMIT, 0);
    u_bench.write_register(commit_address, COMMIT_MASK, 0);
    u_bench.run_instants(PHASE_INSTANTS - COMMIT_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    check_output_drops("end");
    report("end");

    require(ENABLED_MASK, "overrange");
    require(STUCK_MASK, "stuck_events");
    require(INVALID_MASK, "invalid_energy");
    require(TABLE_MASK, "disabled_crystal");
    require(1 << MIXED_BLOCK, "accepted");
    require(SNAPSHOT_MASK, "snapshot_drop");
    require(1 << TAG_ERROR_BLOCK, "tag_errors");
    require_distinct(QUIET_MASK, "stuck_events");
    u_bench.finish("tb_kgl_top_counters");
  endtask
end

task automatic kgl_top_counters_body();
  kgl_top_counters.run();
endtask
