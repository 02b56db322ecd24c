// Target 4: one block flooded at 20 M pulses/s, the other blocks bit-identical to a run without it
if (1) begin : kgl_top_isolation
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int FLOODED = 6;
  localparam int RUNS = 2;
  localparam int SETTLE_CYCLES = 4000;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int TOKEN_OFFSET = 'h1C;
  localparam real SAMPLE_RATE = 112.5e6;
  localparam real FLOOD_RATE = 20.0e6;
  localparam real BLOCK_RATE = 500.0e3;
  localparam real PAIR_RATE = 1.5e6;
  localparam longint unsigned CYCLE_LIMIT = 40_000_000;

  // The token bucket holds the flooded block to about 300 k singles/s, so its
  // surplus is counted as admission drops before it reaches the shared buffer.
  localparam int TOKEN_RATE = 175;
  localparam int TOKEN_DEPTH = 4;

  int seed;
  int instants;
  int excluded;
  int differences;
  longint injected[RUNS][BLOCKS];
  longint compared_singles;

  // Pairs only among the fifteen other blocks, which keep 500 k pulses/s each
  function automatic string traffic(input bit flood);
    real single_rate;
    single_rate = BLOCK_RATE - 2.0 * PAIR_RATE / real'(BLOCKS - 1);
    return $sformatf(
        "rate=%0.0f;rate.%0d=%0.0f;resolution.%0d=4;until.%0d=%0d;pair=random;pair_blocks=%0d;pair_rate=%0.0f;pair_time=-1:1",
        single_rate,
        FLOODED,
        flood ? FLOOD_RATE : 0.0,
        FLOODED,
        FLOODED,
        instants,
        excluded ^ ((1 << BLOCKS) - 1),
        PAIR_RATE
    );
  endfunction

  task automatic report(input int run);
    $display("run %0d (%s): flooded block %0d injected %0d, accepted %0d, pile-up %0d, drain %0d,",
             run, run == 0 ? "without flood" : "with flood", FLOODED, u_bench.injected[FLOODED],
             u_bench.counter_of(FLOODED, "accepted"), u_bench.counter_of(FLOODED, "pileup"),
             u_bench.counter_of(FLOODED, "drain_loss"));
    $display("  admission %0d, buffer full %0d, late %0d, no time %0d, singles-list drops %0d",
             u_bench.counter_of(FLOODED, "admission_drop"), u_bench.counter_of(FLOODED,
                                                                                "buffer_full_drop"),
             u_bench.counter_of(FLOODED, "late_drop"), u_bench.counter_of(FLOODED, "no_time"),
             u_bench.counter_of(FLOODED, "singles_list_drop"));
  endtask

  // The accounting identity of every block but the flooded one
  function automatic void check_others();
    string names[9] = '{
        "accepted",
        "pileup",
        "drain_loss",
        "admission_drop",
        "buffer_full_drop",
        "late_drop",
        "invalid_energy",
        "disabled_crystal",
        "no_time"
    };
    for (int b = 0; b < BLOCKS; b++) begin
      longint total;
      if (b == FLOODED) begin
        continue;
      end
      total = 0;
      foreach (names[i]) begin
        total += longint'(unsigned'(u_bench.counter_of(b, names[i])));
      end
      if (total != u_bench.injected[b]) begin
        u_bench.error($sformatf(
                      "block %0d: %0d pulses injected, outcome counters sum to %0d",
                      b,
                      u_bench.injected[b],
                      total
                      ));
      end
      if (u_bench.counter_of(b, "buffer_full_drop") != 0 || u_bench.counter_of(b, "late_drop") != 0)
      begin
        u_bench.error($sformatf("block %0d lost singles to buffer space or lateness", b));
      end
    end
  endfunction

  task automatic run();
    seed = test_seed();
    if (!$value$plusargs("instants=%d", instants)) begin
      instants = 12_000;
    end
    excluded = 1 << FLOODED;
    u_log.excluded_blocks = excluded;
    u_bench.setup(seed, CYCLE_LIMIT);

    // Run 0 leaves the flooded block quiet, run 1 floods it; the cycle timing is the same
    for (int run = 0; run < RUNS; run++) begin
      u_bench.assert_reset();
      u_bench.restart_quiet();
      u_bench.release_reset(4);
      u_bench.wait_release();
      u_bench.run_sequence("coinc");
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * FLOODED + TOKEN_OFFSET,
                             (TOKEN_DEPTH << 16) | TOKEN_RATE, 0);
      u_bench.run_sequence("blocks");
      u_bench.wait_cycles(SETTLE_CYCLES);
      u_bench.run_sequence("sync_value");
      u_bench.pulse_sync();
      u_bench.link.set_profile(LINK_10G);
      u_log.start(run);
      u_bench.run_sequence("run");
      u_bench.start_traffic("poisson_8m", traffic(run == 1), seed);
      u_bench.run_instants(instants);
      u_bench.stop_traffic();
      u_bench.drain_and_check();
      u_log.stop();
      u_bench.reconcile_singles(u_bench.all_blocks());
      check_others();
      report(run);
      for (int b = 0; b < BLOCKS; b++) begin
        injected[run][b] = u_bench.injected[b];
      end
    end

    // Same pulses on the other blocks, so the same singles and coincidences among them
    for (int b = 0; b < BLOCKS; b++) begin
      if (b != FLOODED && injected[0][b] != injected[1][b]) begin
        u_bench.error($sformatf(
                      "block %0d: %0d pulses without the flood, %0d with it",
                      b,
                      injected[0][b],
                      injected[1][b]
                      ));
      end
    end
    differences = u_log.compare(excluded);
    if (differences != 0) begin
      u_bench.error($sformatf("%0d streams of the other blocks differ under the flood", differences));
    end
    compared_singles = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      if (b != FLOODED) begin
        compared_singles += longint'(u_log.single_count(1, b));
      end
    end
    $display("target 4: %0d pulses on the flooded block in %0d instants, %0.2f M/s (required 20)",
             injected[1][FLOODED], instants,
             real'(injected[1][FLOODED]) * SAMPLE_RATE / real'(instants) / 1.0e6);
    $display("target 4: %0d singles, %0d prompt and %0d delayed records of the other blocks compared, %0d differ (required 0)",
             compared_singles, u_log.prompt_count(1), u_log.delayed_count(1), differences);
    u_bench.finish("tb_kgl_top_isolation");
  endtask
end

task automatic kgl_top_isolation_body();
  kgl_top_isolation.run();
endtask
