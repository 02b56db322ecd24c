// Bursts of every block inside one prompt window, and delay line drops at equal times, under the three policies
task automatic kgl_top_coinc_loss_body();
  localparam int POLICIES = 3;
  localparam int SETTLE_CYCLES = 4000;
  localparam int WINDOW = 255;
  localparam int DELAY = 1024;
  localparam longint unsigned INSTANT_CYCLES = 4;
  localparam int BURST_SPACING = 40;
  localparam int BURSTS = 20;
  localparam longint unsigned TRAIN_OFFSET = INSTANT_CYCLES * longint'(DELAY);
  localparam int PROBE_A = NUM_BLOCKS - 2;
  localparam int PROBE_B = NUM_BLOCKS - 1;
  localparam longint unsigned STALL_FOREVER = 64'd1 << 40;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  // Three blocks with the same pedestals, so one pulse gives the same single
  // on each, apart from their coarse offsets of -1, 0 and +1/64 sample
  localparam int EDGE_BLOCKS = 3;
  localparam int EDGE_BLOCK[EDGE_BLOCKS] = '{7, 3, 11};
  localparam int EDGE_COARSE[EDGE_BLOCKS] = '{-1, 0, 1};
  localparam string EDGE_PULSE = "5.25:0.5:0.7:0.2:0.2";
  localparam string EDGE_NAME[3] = '{"one LSB before", "at", "one LSB after"};

  int seed;
  int policy;
  int overflows_before;
  int drops_before;
  int overflows;
  int drops;
  int model_drops;
  int model_drops_before;
  int edge_met[3];
  int edge_dropped[3];
  int edge_met_before[3];
  int edge_dropped_before[3];
  longint unsigned burst_start;
  string burst_options;
  string quiet_edges;
  string edge_pulses;

  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();

  // Edge blocks without noise, also between the trains, so that a placed
  // pulse repeats exactly. The filters see every sample of the last 20
  // instants ahead of a pulse.
  quiet_edges = "";
  edge_pulses = "";
  for (int e = 0; e < EDGE_BLOCKS; e++) begin
    quiet_edges = {quiet_edges, $sformatf(";rate.%0d=0;sigma.%0d=0", EDGE_BLOCK[e], EDGE_BLOCK[e])};
    edge_pulses = {edge_pulses, $sformatf(";pulse=%0d:%s", EDGE_BLOCK[e], EDGE_PULSE)};
    void'(kgl_seq_set_block(EDGE_BLOCK[e], "coarse_offset", EDGE_COARSE[e]));
    for (int c = 0; c < 4; c++) begin
      if (kgl_wg_pedestal(u_bench.quiet_generator, 4 * EDGE_BLOCK[e] + c) !=
          kgl_wg_pedestal(u_bench.quiet_generator, 4 * EDGE_BLOCK[0] + c)) begin
        u_bench.error($sformatf("block %0d and block %0d differ in pedestals", EDGE_BLOCK[e],
                                EDGE_BLOCK[0]));
      end
    end
  end
  while (u_bench.quiet_cycles % INSTANT_CYCLES != 0) @(posedge u_bench.clk);
  kgl_wg_destroy(u_bench.quiet_generator);
  void'(kgl_wg_set_preset("poisson_8m"));
  void'(kgl_wg_set_option("rate=0"));
  for (int e = 0; e < EDGE_BLOCKS; e++) begin
    void'(kgl_wg_set_option($sformatf("sigma.%0d=0", EDGE_BLOCK[e])));
  end
  u_bench.stage_generator(seed);
  u_bench.quiet_generator = kgl_wg_create();
  if (u_bench.quiet_generator < 0) begin
    $display("FAIL no quiet source without noise on the edge blocks");
    $fatal(1);
  end

  void'(kgl_seq_set("window", WINDOW));
  void'(kgl_seq_set("delay", DELAY));
  // No reservations, so the singles held for one merge bound fit in the pool
  void'(kgl_seq_set("buffer", MERGE_DEPTH << 16));
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);

  // Every block but the edge blocks fires within one sample of the others
  // once per burst, so 13 singles fall inside one prompt window. The bursts
  // of one train span less than DELAY, so no copy leaves the delay line while
  // it fills. The edge pulse on block 3 comes first, so the line holds its
  // copy and the first 255 burst singles, and drops the rest.
  burst_options =
      $sformatf("rate=1e6;spacing=%0d;until=%0d", BURST_SPACING, BURST_SPACING * BURSTS);

  overflows_before = 0;
  drops_before = 0;
  model_drops_before = 0;
  for (int k = 0; k < 3; k++) begin
    edge_met_before[k] = 0;
    edge_dropped_before[k] = 0;
  end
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
    u_bench.start_traffic("poisson_8m", {
                          burst_options,
                          quiet_edges,
                          $sformatf(";pulse=%0d:%s", EDGE_BLOCK[1], EDGE_PULSE)
                          }, seed * POLICIES + phase);
    burst_start = u_bench.quiet_cycles;
    u_bench.run_instants(BURST_SPACING * BURSTS);
    u_bench.stop_traffic();
    u_bench.link.set_profile(LINK_FULL);

    // Exactly one delay later the edge pulse repeats on the three edge
    // blocks, one LSB before, at and one LSB after its copy, so the first two
    // find the line full and the third finds the copy gone. Then the last two
    // blocks fire again, and burst k of this train meets the copies of burst
    // k of the first within about a sample.
    while (u_bench.quiet_cycles + INSTANT_CYCLES <= burst_start + TRAIN_OFFSET) begin
      @(posedge u_bench.clk);
    end
    u_bench.start_traffic("poisson_8m", {
                          burst_options,
                          $sformatf(";rate=0;rate.%0d=1e6;rate.%0d=1e6", PROBE_A, PROBE_B),
                          quiet_edges,
                          edge_pulses
                          }, seed * POLICIES + phase + 100);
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

    // Singles that met a full line whose oldest copy was one LSB from their
    // own time, as the model counted them
    for (int k = 0; k < 3; k++) begin
      edge_dropped[k] = kgl_dpi_delay_line_edge(u_bench.model, k - 1, 1);
      edge_met[k] = kgl_dpi_delay_line_edge(u_bench.model, k - 1, 0) + edge_dropped[k];
      $display("policy %0d: oldest copy %s the single: %0d singles, %0d dropped", policy,
               EDGE_NAME[k], edge_met[k] - edge_met_before[k],
               edge_dropped[k] - edge_dropped_before[k]);
      if (edge_met[k] == edge_met_before[k]) begin
        u_bench.error($sformatf("policy %0d: no single met a full line with the oldest copy %s it",
                                policy, EDGE_NAME[k]));
      end
      edge_met_before[k] = edge_met[k];
      edge_dropped_before[k] = edge_dropped[k];
    end
    overflows_before = overflows;
    drops_before = drops;
    model_drops_before = model_drops;
  end
  u_bench.reconcile_singles(u_bench.all_blocks());
  u_bench.check_identity(1'b0);
  u_bench.finish("tb_kgl_top_coinc_loss");
endtask
