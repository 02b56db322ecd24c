// Back-to-back pairs on 16 blocks under the three policies, prompt and delayed
task automatic kgl_top_pairs_body();
  localparam int POLICIES = 3;
  localparam int SETTLE_CYCLES = 4000;
  localparam int RUN_INSTANTS = 12_000;
  localparam int FRAME_INSTANTS = 3000;
  localparam int ENERGY_LOW = 6000;
  localparam int ENERGY_HIGH = 24_000;
  localparam int FULL_ENERGY_HIGH = 'hFFFF;
  localparam int EXCLUDED_A = 2;
  localparam int EXCLUDED_B = 3;
  localparam longint unsigned CYCLE_LIMIT = 800_000;

  int seed;

  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();
  void'(kgl_seq_set("frame_period", FRAME_INSTANTS));
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);
  u_bench.link.set_profile(LINK_10G);

  for (int policy = 0; policy < POLICIES; policy++) begin
    void'(kgl_seq_set("policy", policy));

    // Kill all with an energy window inside the pulse range, highest energy
    // with one pair of blocks excluded. Three pairs on the excluded blocks
    // come on top of the random ones, so the exclusion is always tried.
    void'(kgl_seq_set("energy_low", policy == 1 ? ENERGY_LOW : 0));
    void'(kgl_seq_set("energy_high", policy == 1 ? ENERGY_HIGH : FULL_ENERGY_HIGH));
    void'(kgl_seq_set_block(EXCLUDED_A, "pair_map", policy == 2 ? ~(1 << EXCLUDED_B) : -1));
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("run");
    u_bench.start_traffic("b2b_pairs", $sformatf(
                          "pair_time=-1:1;pair_burst=2000:1:0.5:%0d;pair_burst=5000:1:-0.4:%0d;pair_burst=8000:1:0.0:%0d",
                          EXCLUDED_A,
                          EXCLUDED_A,
                          EXCLUDED_A
                          ), seed * POLICIES + policy);
    u_bench.run_instants(RUN_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    $display("policy %0d: %0d prompt and %0d delayed records so far", policy,
             u_bench.packets[PACKET_PROMPT], u_bench.packets[PACKET_DELAYED]);
  end
  u_bench.reconcile_singles(u_bench.all_blocks());
  u_bench.finish("tb_kgl_top_pairs");
endtask
