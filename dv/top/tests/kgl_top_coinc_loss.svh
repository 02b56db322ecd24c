// Bursts of every block inside one prompt window, and delay line drops, under the three policies
task automatic kgl_top_coinc_loss_body();
  localparam int POLICIES = 3;
  localparam int SETTLE_CYCLES = 4000;
  localparam int WINDOW = 255;
  localparam int DELAY = 1024;
  localparam longint unsigned INSTANT_CYCLES = 4;
  localparam int BURST_SPACING = 40;
  localparam int BURSTS = 20;
  localparam longint unsigned TRAIN_OFFSET =
      INSTANT_CYCLES * (longint'(DELAY) + longint'(BURST_SPACING));
  localparam int PROBE_A = NUM_BLOCKS - 2;
  localparam int PROBE_B = NUM_BLOCKS - 1;
  localparam longint unsigned STALL_FOREVER = 64'd1 << 40;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  int seed;
  int policy;
  int overflows_before;
  int drops_before;
  int overflows;
  int drops;
  int model_drops;
  int model_drops_before;
  longint unsigned burst_start;
  string burst_options;

  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();
  void'(kgl_seq_set("window", WINDOW));
  void'(kgl_seq_set("delay", DELAY));
  // No reservations, so the singles held for one merge bound fit in the pool
  void'(kgl_seq_set("buffer", MERGE_DEPTH << 16));
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);

  // Every block fires within one sample of the others once per burst, so
  // 16 singles fall inside one prompt window. The bursts of one train span
  // less than DELAY, so no copy leaves the delay line while it fills and
  // every single past the 256th is dropped.
  burst_options =
      $sformatf("rate=1e6;spacing=%0d;until=%0d", BURST_SPACING, BURST_SPACING * BURSTS);

  overflows_before = 0;
  drops_before = 0;
  model_drops_before = 0;
  for (int phase = 0; phase < POLICIES; phase++) begin

    // Kill all and highest energy on the full pair map with the link stalled
    // through the first train, all pairs on a star around the last block
    policy = (phase + 1) % POLICIES;
    void'(kgl_seq_set("policy", policy));
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      void'(kgl_seq_set_block(b, "pair_map",
                              policy == 0 && b != PROBE_B ? 1 << PROBE_B : u_bench.all_blocks()));
    end
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("run");
    if (policy == 0) begin
      u_bench.link.set_profile(LINK_FULL);
    end else begin
      u_bench.link.stall_period = STALL_FOREVER;
      u_bench.link.stall_length = STALL_FOREVER - 1;
      u_bench.link.set_profile(LINK_STALL);
    end
    u_bench.start_traffic("poisson_8m", burst_options, seed * POLICIES + phase);
    burst_start = u_bench.quiet_cycles;
    u_bench.run_instants(BURST_SPACING * BURSTS);
    u_bench.stop_traffic();
    u_bench.link.set_profile(LINK_FULL);

    // The last two blocks fire again one delay and one burst later, so burst
    // k of this train meets the copies of burst k + 1 of the first. Every copy
    // that found room gives delayed records and every dropped one gives none.
    // The extra burst keeps the copies of burst 0 clear of the first insert,
    // because the progress at which a copy leaves is not exact.
    while (u_bench.quiet_cycles + INSTANT_CYCLES <= burst_start + TRAIN_OFFSET) begin
      @(posedge u_bench.clk);
    end
    u_bench.start_traffic("poisson_8m", $sformatf(
                          "%s;rate=0;rate.%0d=1e6;rate.%0d=1e6", burst_options, PROBE_A, PROBE_B),
                          seed * POLICIES + phase + 100);
    if (u_bench.quiet_cycles != burst_start + TRAIN_OFFSET) begin
      u_bench.error($sformatf(
                    "second train %0d cycles after the first, expected %0d",
                    u_bench.quiet_cycles - burst_start,
                    TRAIN_OFFSET
                    ));
    end
    u_bench.run_instants(BURST_SPACING * BURSTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();

    overflows = u_bench.register_value[kgl_seq_global_address("window_overflows")];
    drops = u_bench.register_value[kgl_seq_global_address("delay_line_drops")];
    model_drops = u_bench.model_value[kgl_seq_global_address("delay_line_drops")];
    if (model_drops == model_drops_before) begin
      u_bench.error($sformatf("policy %0d: the model expects no delay line drop", policy));
    end
    $display(
        "policy %0d: %0d window overflows, %0d delay line drops, %0d prompt and %0d delayed records so far",
        policy, overflows - overflows_before, drops - drops_before, u_bench.packets[PACKET_PROMPT],
        u_bench.packets[PACKET_DELAYED]);
    overflows_before = overflows;
    drops_before = drops;
    model_drops_before = model_drops;
  end
  u_bench.reconcile_singles(u_bench.all_blocks());
  u_bench.check_identity(1'b0);
  u_bench.finish("tb_kgl_top_coinc_loss");
endtask
