// Snapshots against the model with pile-up inside the CFT delay, then target 3 on a saturated link
if (1) begin : kgl_top_snapshot
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int WEIGHT_SETS = 3;
  localparam int MIXED_SET = 2;
  localparam int SHORT_POST = 3;
  localparam int SETTLE_CYCLES = 4000;
  localparam int CONTENT_INSTANTS = 12_000;
  localparam int CONTENT_FRAME_INSTANTS = 2500;
  localparam int SNAPSHOT_OFF_BLOCK = 15;
  localparam int CLAMPED_BLOCK = 14;
  localparam int SHORT_BLOCK = 12;
  localparam longint unsigned CONTENT_STALL_PERIOD = 30_000;
  localparam longint unsigned CONTENT_STALL_LENGTH = 15_000;
  localparam int PILEUP_A = 2;
  localparam int PILEUP_B = 3;
  localparam int LONG_CFT_DELAY = 8;
  localparam int SHORT_CFT_DELAY = 2;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int SNAPSHOT_OFFSET = 'h28;
  localparam int WEIGHT_OFFSET = 'h2C;
  localparam int SHARE_PRE = 4;
  localparam int SHARE_POST = 28;
  localparam int SHARE_WARMUP_INSTANTS = 3000;
  localparam int SHARE_STEP_INSTANTS = 2000;
  localparam int SHARE_INSTANT_LIMIT = 5_000_000;
  localparam real SHARE_TOLERANCE = 0.05;
  localparam real SAMPLE_RATE = 112.5e6;
  localparam longint unsigned CYCLE_LIMIT = 64'd2_000_000_000;

  // Frame marks of 34 beats every 100 instants take about a quarter of the
  // link, so that even the block with the largest weight share offers more
  // snapshots than its share carries and every block stays backlogged.
  localparam int SHARE_FRAME_INSTANTS = 100;

  int seed;
  int required;
  int only_set;
  int weight[BLOCKS];
  longint delivered[BLOCKS];
  int snapshot_value;

  function automatic int block_register(input int block, input int offset);
    return BLOCK_BASE + BLOCK_SPAN * block + offset;
  endfunction

  function automatic int snapshot_setting(input int pre, input int post, input int prescale);
    return (prescale << 16) | (post << 8) | pre;
  endfunction

  task automatic write_weights();
    for (int b = 0; b < BLOCKS; b++) begin
      u_bench.write_register(block_register(b, WEIGHT_OFFSET), (weight[b] << 8) | 1, 0);
    end
  endtask

  // Identity of the blocks whose pulses keep the pulse-pair resolution
  function automatic void check_identity_except(input int skipped);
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
      if (((skipped >> b) & 1) != 0) begin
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
    end
  endfunction

  // Snapshot settings differ per block: PRE from 0, POST past the hold-off,
  // prescale 0 to 3, one block clamped and one with snapshots off. Block 12
  // takes one-word snapshots at a high rate, so during a link stall it reaches
  // the limit of 16 waiting snapshots before its packet buffer is full.
  task automatic content_run();
    void'(kgl_seq_set("run_snapshot", 1));
    void'(kgl_seq_set("snapshot", 1));
    void'(kgl_seq_set_block(SNAPSHOT_OFF_BLOCK, "snapshot", 0));
    void'(kgl_seq_set("cft_delay", LONG_CFT_DELAY));
    void'(kgl_seq_set("frame_period", CONTENT_FRAME_INSTANTS));
    u_bench.run_sequence("coinc");
    for (int b = 0; b < BLOCKS; b++) begin
      int pre;
      int post;
      pre = (5 * b) % 13;
      post = 32 - pre - 4 * (b % 4);
      snapshot_value = b == CLAMPED_BLOCK ? snapshot_setting(20, 30, 1) :
          b == SHORT_BLOCK ? snapshot_setting(0, 1, 0) : snapshot_setting(pre, post, b % 4);
      u_bench.write_register(block_register(b, SNAPSHOT_OFFSET), snapshot_value, 0);
      weight[b] = b % 8 + 1;
    end
    write_weights();
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.link.stall_period = CONTENT_STALL_PERIOD;
    u_bench.link.stall_length = CONTENT_STALL_LENGTH;
    u_bench.link.set_profile(LINK_STALL);
    u_bench.run_sequence("run");

    // Blocks 2 and 3 get a second pulse 2 to 7 instants after most arrivals, inside d = 8
    u_bench.start_traffic("b2b_pairs", $sformatf(
                          "pair_time=-1:1;follow.%0d=0.6;follow.%0d=0.6;follow_gap=2:7;resolution.%0d=1;resolution.%0d=1;rate.%0d=1.5e6",
                          PILEUP_A,
                          PILEUP_B,
                          PILEUP_A,
                          PILEUP_B,
                          SHORT_BLOCK
                          ), seed);
    u_log.start(0);
    u_bench.run_instants(CONTENT_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    u_log.stop();
    u_bench.reconcile_singles(u_bench.all_blocks());
    check_identity_except((1 << PILEUP_A) | (1 << PILEUP_B));

    for (int b = 0; b < BLOCKS; b++) begin
      $display("snapshots: block %2d delivered %0d, SNAPSHOT_DROP %0d, pile-up %0d", b,
               u_log.snapshots[b], u_bench.counter_of(b, "snapshot_drop"), u_bench.counter_of(
               b, "pileup"));
      $display("  accepted %0d (model %0d), buffer full %0d (model %0d), list drops %0d, listed %0d, exact %0d",
               u_bench.counter_of(b, "accepted"), u_bench.model_counter_of(b, "accepted"),
               u_bench.counter_of(b, "buffer_full_drop"), u_bench.model_counter_of(
               b, "buffer_full_drop"), u_bench.counter_of(b, "singles_list_drop"),
               u_bench.singles_delivered[b], kgl_dpi_block_exact(u_bench.model, b));
      if (b == SNAPSHOT_OFF_BLOCK && u_log.snapshots[b] != 0) begin
        u_bench.error($sformatf("block %0d sent snapshots with BLK_CTRL.SNAPSHOT clear", b));
      end
      if (b != SNAPSHOT_OFF_BLOCK && u_log.snapshots[b] == 0) begin
        u_bench.error($sformatf("block %0d sent no snapshot", b));
      end
    end
    if (u_bench.counter_of(SHORT_BLOCK, "snapshot_drop") == 0) begin
      u_bench.error($sformatf("block %0d dropped no snapshot during the link stall", SHORT_BLOCK));
    end
  endtask

  // Target 3: 500 k pulses/s on every block with pairs, 32-word snapshots of every hit.
  // The third set mixes 3-word snapshots at weight 1 on even blocks with 32-word
  // ones at weight 8 on odd blocks, so the shares must hold in beats, not packets.
  task automatic share_run(input int set);
    longint instants;
    longint measured;
    int lowest;
    int goal;
    longint total;
    int weight_sum;
    real share;
    real expected;
    real ratio;
    real worst;

    for (int b = 0; b < BLOCKS; b++) begin
      case (set)
        0: weight[b] = b == 0 ? 3 : 2;
        1: weight[b] = b % 8 + 1;
        default: weight[b] = b % 2 == 0 ? 1 : 8;
      endcase
    end

    // A reset clears the counters, so the identity and drops are per set
    u_bench.reset_chip(4);
    u_bench.wait_release();
    void'(kgl_seq_set("cft_delay", SHORT_CFT_DELAY));
    void'(kgl_seq_set("frame_period", SHARE_FRAME_INSTANTS));
    void'(kgl_seq_set("run_snapshot", 1));
    void'(kgl_seq_set("snapshot", 1));
    u_bench.run_sequence("coinc");
    for (int b = 0; b < BLOCKS; b++) begin
      u_bench.write_register(block_register(b, SNAPSHOT_OFFSET),
                             set == MIXED_SET && b % 2 == 0 ? snapshot_setting(0, SHORT_POST, 0) :
                             snapshot_setting(SHARE_PRE, SHARE_POST, 0), 0);
    end
    write_weights();
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.link.set_profile(LINK_10G);
    u_bench.run_sequence("run");
    u_bench.start_traffic("poisson_8m", "rate=250e3;pair=random;pair_rate=2e6;pair_time=-1:1",
                          seed * WEIGHT_SETS + set);
    u_bench.run_instants(SHARE_WARMUP_INSTANTS);

    // Count until the block with the smallest weight has its share of snapshots.
    // The mixed set counts four times as long, because one 33-beat packet is a
    // large step in the beat share of a block at weight 8.
    goal = set == MIXED_SET ? 4 * required : required;
    u_log.start(0);
    instants = 0;
    do begin
      u_bench.run_instants(SHARE_STEP_INSTANTS);
      instants += longint'(SHARE_STEP_INSTANTS);
      lowest = u_log.snapshots[0];
      for (int b = 1; b < BLOCKS; b++) begin
        if (u_log.snapshots[b] < lowest) lowest = u_log.snapshots[b];
      end
    end while (lowest < goal && instants < longint'(SHARE_INSTANT_LIMIT));
    u_log.stop();
    delivered = u_log.snapshot_beats;
    measured = instants;
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    u_bench.reconcile_singles(u_bench.all_blocks());
    check_identity_except(0);

    total = 0;
    weight_sum = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      total += delivered[b];
      weight_sum += weight[b];
    end
    worst = 0.0;
    $display("target 3 set %0d: %0d snapshot beats in %0.3f ms, required share within %0.0f%% of the weight share",
             set, total, real'(measured) / SAMPLE_RATE * 1.0e3, SHARE_TOLERANCE * 100.0);
    for (int b = 0; b < BLOCKS; b++) begin
      share = real'(delivered[b]) / real'(total);
      expected = real'(weight[b]) / real'(weight_sum);
      ratio = share / expected;
      if (ratio - 1.0 > worst) worst = ratio - 1.0;
      if (1.0 - ratio > worst) worst = 1.0 - ratio;
      $display("block %2d: weight %0d, %0d snapshots, %0d beats, share %0.3f%%, weight share %0.3f%%, ratio %0.4f, drops %0d",
               b, weight[b], u_log.snapshots[b], delivered[b], share * 100.0, expected * 100.0,
               ratio, u_bench.counter_of(b, "snapshot_drop"));
      if (ratio < 1.0 - SHARE_TOLERANCE || ratio > 1.0 + SHARE_TOLERANCE) begin
        u_bench.error($sformatf("block %0d snapshot share off its weight share by more than %0.0f%%", b,
                      SHARE_TOLERANCE * 100.0));
      end
      if (u_log.snapshots[b] < goal) begin
        u_bench.error($sformatf("block %0d delivered %0d snapshots, the run needs %0d", b,
                      u_log.snapshots[b], goal));
      end

      // Backlog and coincidence precedence: snapshots were refused, singles never
      if (u_bench.counter_of(b, "snapshot_drop") == 0) begin
        u_bench.error($sformatf("block %0d dropped no snapshot, so it was not backlogged", b));
      end
      if (u_bench.counter_of(b, "buffer_full_drop") != 0 || u_bench.counter_of(b, "late_drop") != 0)
      begin
        u_bench.error($sformatf("block %0d lost singles behind the snapshot traffic", b));
      end
    end
    $display("target 3 set %0d: largest deviation %0.2f%% (required at most %0.0f%%), %0d prompt records",
             set, worst * 100.0, SHARE_TOLERANCE * 100.0, u_bench.packets[PACKET_PROMPT]);
  endtask

  task automatic run();
    seed = test_seed();
    if (!$value$plusargs("snapshots=%d", required)) begin
      required = 1000;
    end
    u_bench.setup(seed, CYCLE_LIMIT);
    u_bench.reset_chip(4);
    u_bench.wait_release();
    if (!$test$plusargs("shares_only")) begin
      content_run();
    end
    if (!$value$plusargs("weight_set=%d", only_set)) begin
      only_set = -1;
    end
    for (int set = 0; set < WEIGHT_SETS; set++) begin
      if (only_set < 0 || only_set == set) begin
        share_run(set);
      end
    end
    u_bench.finish("tb_kgl_top_snapshot");
  endtask
end

task automatic kgl_top_snapshot_body();
  kgl_top_snapshot.run();
endtask
