// Singles-list shares of the blocks by their weights, and class shares by the quanta, on a saturated link
if (1) begin : kgl_top_list_shares
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int SETTLE_CYCLES = 4000;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int WEIGHT_OFFSET = 'h2C;
  localparam int SNAPSHOT_OFFSET = 'h28;
  localparam int QUANTUM_SINGLES_ADDRESS = 'h58;
  localparam int QUANTUM_SNAPSHOT_ADDRESS = 'h5C;
  localparam int QUANTUM_SINGLES = 64;
  localparam int QUANTUM_SNAPSHOT = 192;
  localparam int SNAPSHOT_PRE = 4;
  localparam int SNAPSHOT_POST = 28;
  localparam int SINGLE_BEATS = 2;
  localparam int ZERO_WEIGHT_BLOCK = 0;
  localparam int LINK_BEATS_PER_72 = 2;
  localparam int WARMUP_INSTANTS = 3000;
  localparam int STEP_INSTANTS = 2000;
  localparam int INSTANT_LIMIT = 2_000_000;
  localparam real RATE_PER_WEIGHT = 600.0e3;
  localparam real SHARE_TOLERANCE = 0.05;
  localparam real SAMPLE_RATE = 112.5e6;
  localparam longint unsigned CYCLE_LIMIT = 64'd400_000_000;

  int seed;
  int required;
  int required_beats;
  int weight[BLOCKS];

  // A weight of 0 counts as 1, so block 0 is written 0 and expected at 1
  function automatic int weight_written(input int block);
    return block == ZERO_WEIGHT_BLOCK ? 0 : weight[block];
  endfunction

  // Poisson pulses in proportion to the weights, more than twice each
  // block's share of the link, so every singles-list queue stays backlogged.
  // A queue holds 8 singles, the quantum of weight 2, so a block can use a
  // larger weight only while its queue refills during its own visit. The
  // weights here are therefore 1 and 2.
  function automatic string traffic();
    string options;
    options = "rate=0";
    for (int b = 0; b < BLOCKS; b++) begin
      options = {options, $sformatf(";rate.%0d=%0.0f", b, RATE_PER_WEIGHT * real'(weight[b]))};
    end
    return options;
  endfunction

  // Coincidences and frame marks off, so the singles list and snapshots share the link
  task automatic set_up(input bit snapshots);
    u_bench.reset_chip(4);
    u_bench.wait_release();
    void'(kgl_seq_set("prompt", 0));
    void'(kgl_seq_set("delayed", 0));
    void'(kgl_seq_set("frame_period", 0));
    void'(kgl_seq_set("run_snapshot", int'(snapshots)));
    void'(kgl_seq_set("snapshot", int'(snapshots)));
    u_bench.run_sequence("coinc");
    for (int b = 0; b < BLOCKS; b++) begin
      weight[b] = b % 2 + 1;
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * b + WEIGHT_OFFSET, (1 << 8) |
                             weight_written(b), 0);
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * b + SNAPSHOT_OFFSET, (SNAPSHOT_POST << 8) |
                             SNAPSHOT_PRE, 0);
    end
    u_bench.write_register(QUANTUM_SINGLES_ADDRESS, QUANTUM_SINGLES, 0);
    u_bench.write_register(QUANTUM_SNAPSHOT_ADDRESS, QUANTUM_SNAPSHOT, 0);
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.link.throttled_beats = LINK_BEATS_PER_72;
    u_bench.link.set_profile(LINK_THROTTLED);
    u_bench.run_sequence("run");
  endtask

  // Beats delivered since the log started, or the singles of the block that
  // delivered fewest, which the run must bring to its goal
  function automatic longint progress(input bit by_beats);
    longint beats;
    longint fewest;
    beats = 0;
    fewest = longint'(u_log.single_count(0, 0));
    for (int b = 0; b < BLOCKS; b++) begin
      beats += u_log.snapshot_beats[b] + longint'(SINGLE_BEATS * u_log.single_count(0, b));
      if (longint'(u_log.single_count(0, b)) < fewest) fewest = longint'(u_log.single_count(0, b));
    end
    return by_beats ? beats : fewest;
  endfunction

  task automatic measure(input bit by_beats, input longint goal, output longint instants);
    longint reached;
    u_bench.start_traffic("poisson_8m", traffic(), seed);
    u_bench.run_instants(WARMUP_INSTANTS);
    u_log.start(0);
    instants = 0;
    do begin
      u_bench.run_instants(STEP_INSTANTS);
      instants += longint'(STEP_INSTANTS);
      reached = progress(by_beats);
    end while (reached < goal && instants < longint'(INSTANT_LIMIT));
    u_log.stop();
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.check_identity(1'b0);
    if (reached < goal) begin
      u_bench.error($sformatf("%0d of the %0d %s delivered in %0d instants", reached, goal,
                              by_beats ? "beats" : "singles of a block", instants));
    end
    for (int b = 0; b < BLOCKS; b++) begin
      if (u_bench.counter_of(b, "buffer_full_drop") != 0 || u_bench.counter_of(b, "late_drop") != 0)
      begin
        u_bench.error($sformatf("block %0d lost singles to buffer space or lateness", b));
      end
    end
  endtask

  function automatic void check_share(input string what, input longint part, input longint total,
                                      input real expected);
    real share;
    real ratio;
    share = real'(part) / real'(total);
    ratio = share / expected;
    $display("%s: share %0.3f%%, expected %0.3f%%, ratio %0.4f", what, share * 100.0,
             expected * 100.0, ratio);
    if (ratio < 1.0 - SHARE_TOLERANCE || ratio > 1.0 + SHARE_TOLERANCE) begin
      u_bench.error($sformatf("%s share off its expected share by more than %0.0f%%", what,
                              SHARE_TOLERANCE * 100.0));
    end
  endfunction

  // Every block backlogged on the singles list alone: packets by weight
  task automatic singles_run();
    longint instants;
    longint total;
    int weight_sum;
    set_up(1'b0);
    measure(1'b0, longint'(required), instants);
    total = 0;
    weight_sum = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      total += longint'(u_log.single_count(0, b));
      weight_sum += weight[b];
    end
    $display("singles list: %0d packets in %0.3f ms", total, real'(instants) / SAMPLE_RATE * 1.0e3);
    for (int b = 0; b < BLOCKS; b++) begin
      check_share($sformatf("block %2d, weight %0d written %0d, %0d singles, %0d list drops", b,
                            weight[b], weight_written(b), u_log.single_count(0, b),
                            u_bench.counter_of(b, "singles_list_drop")),
                  longint'(u_log.single_count(0, b)), total, real'(weight[b]) / real'(weight_sum));
      if (u_bench.counter_of(b, "singles_list_drop") == 0) begin
        u_bench.error($sformatf("block %0d dropped no singles-list entry, so it was not backlogged",
                                b));
      end
    end
  endtask

  // Singles list and snapshots both backlogged: beats by the class quanta
  task automatic class_run();
    longint instants;
    longint singles_beats;
    longint snapshot_beats;
    set_up(1'b1);
    measure(1'b1, longint'(required_beats), instants);
    singles_beats = 0;
    snapshot_beats = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      singles_beats += longint'(SINGLE_BEATS * u_log.single_count(0, b));
      snapshot_beats += u_log.snapshot_beats[b];
    end
    $display("classes: %0d singles-list and %0d snapshot beats in %0.3f ms", singles_beats,
             snapshot_beats, real'(instants) / SAMPLE_RATE * 1.0e3);
    check_share($sformatf("singles list at quantum %0d", QUANTUM_SINGLES), singles_beats,
                singles_beats + snapshot_beats, real'(QUANTUM_SINGLES) / real'(QUANTUM_SINGLES +
                                                                             QUANTUM_SNAPSHOT));
    for (int b = 0; b < BLOCKS; b++) begin
      if (u_bench.counter_of(b, "snapshot_drop") == 0 ||
          u_bench.counter_of(b, "singles_list_drop") == 0) begin
        u_bench.error($sformatf("block %0d dropped no snapshot or no singles-list entry", b));
      end
    end
  endtask

  task automatic run();
    seed = test_seed();
    if (!$value$plusargs("list_singles=%d", required)) begin
      required = 200;
    end
    if (!$value$plusargs("class_beats=%d", required_beats)) begin
      required_beats = 40 * (QUANTUM_SINGLES + QUANTUM_SNAPSHOT);
    end
    u_bench.setup(seed, CYCLE_LIMIT);
    singles_run();
    class_run();
    u_bench.finish("tb_kgl_top_list_shares");
  endtask
end

task automatic kgl_top_list_shares_body();
  kgl_top_list_shares.run();
endtask
