// A block committed with its singles in flight, the others unchanged; pairs across the time base wrap
if (1) begin : kgl_top_reconfig
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int CHANGED = 5;
  localparam int RUNS = 2;
  localparam int SETTLE_CYCLES = 6000;
  localparam int LEAD_INSTANTS = 3000;
  localparam int IN_FLIGHT_INSTANTS = 40;
  localparam int TAIL_INSTANTS = 5000;
  localparam int SINGLE_WAIT_LIMIT = 20_000;
  localparam int ACCEPTED_OFFSET = 'h80;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int HOLDOFF_OFFSET = 'h0C;
  localparam int BASELINE_OFFSET = 'h10;
  localparam int NEW_HOLDOFF = 40;
  localparam int NEW_BASELINE = 3;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;
  localparam int WRAP_INSTANTS = 1500;
  localparam int DELAY = 256;
  localparam int BURST_PAIRS = 8;
  localparam longint COUNT_SPAN = 64'h0001_0000_0000_0000;
  localparam longint TIME_MASK = 64'h003F_FFFF_FFFF_FFFF;

  int seed;
  int differences;
  int commit_address;
  longint commit_instant[RUNS];
  longint wrap_instant[RUNS];
  int prompts_across;
  int delayed_across;
  longint compared_singles;

  // Eight pairs one instant apart on blocks 0 to 15 straddle the count wrap
  // whatever the latency from pulse to time stamp. Eight more on blocks 16 to
  // 31 come DELAY later, so the delayed copies straddle it as well.
  function automatic string traffic(input longint wrap);
    return $sformatf(
        "pair_time=-1:1;pair_burst=%0d:%0d:1.0:0;pair_burst=%0d:%0d:%0d.0:16",
        wrap - 4,
        BURST_PAIRS,
        wrap - longint'(DELAY) - 4,
        BURST_PAIRS,
        DELAY + 1
    );
  endfunction

  // Records whose two times lie on both sides of the wrap
  function automatic int across_wrap(input longint words[$], input bit delayed);
    int found;
    found = 0;
    for (int i = 0; i + 2 < words.size(); i += 3) begin
      longint first;
      longint second;
      longint difference;
      difference = longint'($signed(words[i][41:26]));
      first = words[i+1] & TIME_MASK;
      if (delayed) begin
        first = (first + 64 * longint'(DELAY)) & TIME_MASK;
      end
      second = (first + difference) & TIME_MASK;
      if (difference >= 0 ? second < first : second > first) begin
        found++;
      end
    end
    return found;
  endfunction

  // Waits until the model writes a single of the block into the buffer
  task automatic wait_for_single(input int block);
    int accepted;
    int limit;

    accepted = kgl_dpi_counter(u_bench.model, block, ACCEPTED_OFFSET);
    limit = 0;
    while (kgl_dpi_counter(u_bench.model, block, ACCEPTED_OFFSET) == accepted &&
           limit < SINGLE_WAIT_LIMIT) begin
      @(posedge u_bench.clk);
      limit++;
    end
    if (limit == SINGLE_WAIT_LIMIT) begin
      u_bench.error($sformatf("no single of block %0d within %0d cycles", block, SINGLE_WAIT_LIMIT));
    end
  endtask

  task automatic run();
    seed = test_seed();
    u_log.excluded_blocks = 1 << CHANGED;
    u_bench.setup(seed, CYCLE_LIMIT);
    commit_address = kgl_seq_global_address("commit");

    // Run 0 writes the new shadow settings and commits nothing, run 1 commits them
    for (int run = 0; run < RUNS; run++) begin
      u_bench.assert_reset();
      u_bench.restart_quiet();
      u_bench.release_reset(4);
      u_bench.wait_release();
      u_bench.run_sequence("coinc");
      u_bench.run_sequence("blocks");
      u_bench.wait_cycles(SETTLE_CYCLES);
      void'(kgl_seq_set("sync_low", -WRAP_INSTANTS));
      void'(kgl_seq_set("sync_high", 'hFFFF));
      u_bench.run_sequence("sync_value");
      u_bench.pulse_sync();
      u_bench.link.set_profile(LINK_10G);
      u_log.start(run);
      u_bench.run_sequence("run");
      wrap_instant[run] = (COUNT_SPAN - kgl_dpi_count(u_bench.model)) % COUNT_SPAN;
      u_bench.start_traffic("b2b_pairs", traffic(wrap_instant[run]), seed);
      u_bench.run_instants(LEAD_INSTANTS);

      // A single of the block has just been accepted, so it waits in the
      // buffer for the merge horizon while earlier copies sit in the delay line.
      wait_for_single(CHANGED);
      u_bench.run_instants(IN_FLIGHT_INSTANTS);
      commit_instant[run] = kgl_dpi_count(u_bench.model);
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * CHANGED + HOLDOFF_OFFSET, NEW_HOLDOFF, 0);
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * CHANGED + BASELINE_OFFSET, NEW_BASELINE, 0);
      u_bench.write_register(commit_address, run == 1 ? 1 << CHANGED : 0, 0);
      u_bench.run_instants(TAIL_INSTANTS);

      u_bench.stop_traffic();
      u_bench.drain_and_check();
      u_log.stop();
      u_bench.reconcile_singles(u_bench.all_blocks());
      u_bench.check_identity(1'b0);
      $display("run %0d: commit written at count %0d, block %0d accepted %0d, drain losses %0d", run,
               commit_instant[run], CHANGED, u_bench.counter_of(CHANGED, "accepted"),
               u_bench.counter_of(CHANGED, "drain_loss"));
    end

    prompts_across = across_wrap(u_log.prompts[1], 1'b0);
    delayed_across = across_wrap(u_log.delayed[1], 1'b1);
    $display("time base wrap %0d instants into the traffic: %0d prompt and %0d delayed records across it",
             wrap_instant[1], prompts_across, delayed_across);
    if (prompts_across == 0 || delayed_across == 0) begin
      u_bench.error("no prompt or no delayed record across the time base wrap");
    end
    if (commit_instant[0] != commit_instant[1]) begin
      u_bench.error("the two runs reached the commit at different times");
    end
    if (u_bench.counter_of(CHANGED, "drain_loss") == 0) begin
      $display("note: no arrival of block %0d fell into its drain or settle", CHANGED);
    end
    differences = u_log.compare(1 << CHANGED);
    if (differences != 0) begin
      u_bench.error($sformatf("%0d streams of the other blocks differ after the commit", differences
                    ));
    end
    compared_singles = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      if (b != CHANGED) begin
        compared_singles += longint'(u_log.single_count(1, b));
      end
    end
    $display("reconfiguration: %0d singles, %0d prompt and %0d delayed records of the other blocks compared, %0d streams differ",
             compared_singles, u_log.prompt_count(1), u_log.delayed_count(1), differences);
    u_bench.finish("tb_kgl_top_reconfig");
  endtask
end

task automatic kgl_top_reconfig_body();
  kgl_top_reconfig.run();
endtask
