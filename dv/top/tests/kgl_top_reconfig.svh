// A block committed while its singles wait in the buffer during a link stall, and pairs across the time base wrap
if (1) begin : kgl_top_reconfig
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int CHANGED = 5;
  localparam int RUNS = 2;
  localparam int SETTLE_CYCLES = 6000;
  localparam int TAIL_INSTANTS = 5000;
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
  localparam longint unsigned STALL_FOREVER = 1;
  localparam int STATE_SETTLE = 4;

  // Hold, in traffic instants
  // The two fill bursts give more prompt records than the queue holds, so
  // with the link stalled the coincidence unit stops, and it holds the merge
  // once its window ring is full. When that happens depends on the other
  // blocks' traffic. Block 5 gets four pulses 32 instants apart, beyond the
  // hold-off of 24 and the protection interval of 18, from an instant drawn
  // from the seed. At the earliest, the last three are still younger than
  // the merge horizon at the apply, about 40 instants after the commit, so
  // they wait in the buffer whatever the merge does. At the latest, the last
  // hit ends before the commit.
  localparam int FILL_INSTANT = 3000;
  localparam int FILL_PAIRS = 13;
  localparam int FILL_FIRST_BLOCK = 6;
  localparam int FILL_SPACING = 8;
  localparam int STALL_INSTANT = FILL_INSTANT + 150;
  localparam int HELD_PULSES = 4;
  localparam int HELD_SPACING = 32;
  localparam int COMMIT_INSTANT = FILL_INSTANT + 560;
  localparam int RESUME_INSTANT = FILL_INSTANT + 680;
  localparam int HELD_EARLIEST = COMMIT_INSTANT - 232;
  localparam int HELD_LATEST = COMMIT_INSTANT - 136;

  int seed;
  int held_instant;
  int differences;
  int commit_address;
  longint commit_instant[RUNS];
  longint wrap_instant[RUNS];
  int prompts_across;
  int delayed_across;
  longint compared_singles;
  int held_before;
  int held_singles;
  int delivered_before;
  longint apply_instant;

  // Eight pairs one instant apart on blocks 0 to 15 straddle the count wrap
  // whatever the latency from pulse to time stamp. Eight more on blocks 16 to
  // 31 come DELAY later, so the delayed copies straddle it as well. Then come
  // the fill bursts on blocks 6 to 31 and the pulses of block 5, each paired
  // with block 4 half an instant earlier.
  function automatic string traffic(input longint wrap);
    string options;
    options = $sformatf(
        "pair_time=-1:1;pair_burst=%0d:%0d:1.0:0;pair_burst=%0d:%0d:%0d.0:16",
        wrap - 4,
        BURST_PAIRS,
        wrap - longint'(DELAY) - 4,
        BURST_PAIRS,
        DELAY + 1
    );
    for (int burst = 0; burst < 2; burst++) begin
      options = {
        options,
        $sformatf(
            ";pair_burst=%0d:%0d:0.0:%0d", FILL_INSTANT + burst * FILL_SPACING, FILL_PAIRS,
            FILL_FIRST_BLOCK)
      };
    end
    for (int pulse = 0; pulse < HELD_PULSES; pulse++) begin
      options = {
        options,
        $sformatf(";pair_burst=%0d:1:0.5:%0d", held_instant + pulse * HELD_SPACING, CHANGED - 1)
      };
    end
    return options;
  endfunction

  // Waits until the traffic has run for the given number of instants
  task automatic wait_traffic(input int instants);
    while (u_bench.traffic_cycles < 4 * longint'(instants)) @(posedge u_bench.clk);
  endtask

  // Records whose two times lie on both sides of the wrap
  function automatic int across_wrap(input longint words[$], input bit delayed);
    int found;
    found = 0;
    for (int i = 0; i + 2 < words.size(); i += 3) begin
      longint first;
      longint second;
      longint difference;
      difference = longint'($signed(words[i][39:24]));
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

  task automatic run();
    seed = test_seed();
    held_instant = HELD_EARLIEST + int'($urandom_range(HELD_LATEST - HELD_EARLIEST));
    $display("block %0d pulses from traffic instant %0d", CHANGED, held_instant);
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

      // Link stalled from before the fill bursts reach the horizon
      wait_traffic(STALL_INSTANT);
      delivered_before = u_bench.singles_delivered[CHANGED];
      u_bench.link.stall_period = STALL_FOREVER;
      u_bench.link.stall_length = STALL_FOREVER + 1;
      u_bench.link.set_profile(LINK_STALL);

      // Block 5's singles are in the chip when the commit is written
      wait_traffic(held_instant);
      held_before = kgl_dpi_counter(u_bench.model, CHANGED, ACCEPTED_OFFSET);
      wait_traffic(COMMIT_INSTANT);
      held_singles = kgl_dpi_counter(u_bench.model, CHANGED, ACCEPTED_OFFSET) - held_before;

      // A random pulse of block 5 can pile up with one of the four. A hit
      // counted here opened at most 26 instants before the first pulse, and
      // hits are at least 24 apart, so the third opened 22 instants after it
      // or later and is still younger than the horizon at the apply.
      if (held_singles < HELD_PULSES - 1) begin
        u_bench.error($sformatf(
                      "%0d singles of block %0d accepted from instant %0d to the commit, %0d or more expected",
                      held_singles, CHANGED, held_instant, HELD_PULSES - 1));
      end
      commit_instant[run] = kgl_dpi_count(u_bench.model);
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * CHANGED + HOLDOFF_OFFSET, NEW_HOLDOFF, 0);
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * CHANGED + BASELINE_OFFSET, NEW_BASELINE, 0);
      u_bench.write_register(commit_address, run == 1 ? 1 << CHANGED : 0, 0);
      if (run == 1) begin
        while (kgl_dpi_state(u_bench.model, CHANGED) != STATE_SETTLE &&
               u_bench.traffic_cycles < 4 * longint'(RESUME_INSTANT)) begin
          @(posedge u_bench.clk);
        end
        apply_instant = kgl_dpi_count(u_bench.model);
        if (kgl_dpi_state(u_bench.model, CHANGED) != STATE_SETTLE) begin
          u_bench.error($sformatf("block %0d not applied before the link resumed", CHANGED));
        end
        if (u_bench.singles_delivered[CHANGED] != delivered_before) begin
          u_bench.error($sformatf("singles of block %0d left before the apply", CHANGED));
        end
      end
      wait_traffic(RESUME_INSTANT);
      u_bench.link.set_profile(LINK_10G);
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
    if (u_bench.counter_of(CHANGED, "singles_list_drop") != 0 ||
        kgl_dpi_block_exact(u_bench.model, CHANGED) == 0) begin
      u_bench.error($sformatf("not every single of block %0d was compared with the model", CHANGED));
    end
    $display("block %0d: %0d singles accepted from instant %0d, held through the commit at count %0d and the apply at %0d",
             CHANGED, held_singles, held_instant, commit_instant[1], apply_instant);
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
