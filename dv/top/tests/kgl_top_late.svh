// Longest hold-off with the most negative offsets and walk entries: no single is ever late

task automatic kgl_top_late_body();
  localparam int HOLDOFF = 192;
  localparam int COARSE_OFFSET = -512;
  localparam int WALK = -128;
  localparam int FINE_OFFSET = -128;
  localparam int SETTLE_CYCLES = 6000;
  localparam int RUN_INSTANTS = 8000;
  localparam int BURSTS = 4;
  localparam int BURST_SPACING = 1500;
  localparam longint unsigned CYCLE_LIMIT = 1_500_000;

  // Tables take 4,384 writes per block, so four blocks spread over the index
  // range run with the walk and fine offsets and the others in bypass.
  localparam int TABLE_BLOCKS = 4;

  int seed;
  int table_mask;
  string traffic;

  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();

  table_mask = 0;
  for (int i = 0; i < TABLE_BLOCKS; i++) begin
    table_mask |= 1 << (i * (NUM_BLOCKS - 1) / (TABLE_BLOCKS - 1));
  end
  void'(kgl_seq_set("holdoff", HOLDOFF));
  void'(kgl_seq_set("walk", WALK));
  void'(kgl_seq_set("fine_offset", FINE_OFFSET));
  for (int b = 0; b < NUM_BLOCKS; b++) begin
    void'(kgl_seq_set_block(b, "coarse_offset", COARSE_OFFSET));
    void'(kgl_seq_set_block(b, "bypass", int'(((table_mask >> b) & 1) == 0)));
  end
  void'(kgl_seq_set("mask", table_mask));
  u_bench.run_sequence("tables");
  void'(kgl_seq_set("mask", u_bench.all_blocks()));
  u_bench.run_sequence("coinc");
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);
  u_bench.link.set_profile(LINK_10G);
  u_bench.run_sequence("run");

  // Pairs on every block, and bursts that end the hold-off of all blocks
  // within a few instants, so the block builder queues a single from each.
  traffic = "rate=300e3;pair_time=-1:1";
  for (int burst = 0; burst < BURSTS; burst++) begin
    traffic = {traffic, $sformatf(";pair_burst=%0d:%0d:0:0", (burst + 1) * BURST_SPACING,
                                  NUM_BLOCKS / 2)};
  end
  u_bench.start_traffic("b2b_pairs", traffic, seed);
  u_bench.run_instants(RUN_INSTANTS);
  u_bench.stop_traffic();
  u_bench.drain_and_check();
  for (int b = 0; b < NUM_BLOCKS; b++) begin
    if (u_bench.counter_of(b, "late_drop") != 0) begin
      u_bench.error($sformatf("block %0d: %0d late singles", b, u_bench.counter_of(b, "late_drop")));
    end
  end
  u_bench.reconcile_singles(u_bench.all_blocks());
  u_bench.check_identity(1'b0);
  u_bench.finish("tb_kgl_top_late");
endtask
