// Full chain of the first and last block, with tables, against the model and the generator
task automatic kgl_top_chain_body(input string name = "tb_kgl_top_chain");
  localparam int LAST = NUM_BLOCKS - 1;
  localparam int DISABLED_RESIDUE = 5;

  // Depth 2 and about 0.6 tokens per sweep pulse, so the last block loses
  // some singles to admission
  localparam int LAST_BLOCK_TOKEN = (2 << 16) | 100;
  localparam int LAST_COARSE_OFFSET = -37;
  localparam int SETTLE_CYCLES = 4000;
  localparam int SWEEP_INSTANTS = 15_200;
  localparam longint unsigned CYCLE_LIMIT = 400_000;

  int seed;
  int chain_mask;

  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();

  // Tables and settings of the two blocks
  chain_mask = (1 << LAST) | 1;
  void'(kgl_seq_set("mask", chain_mask));
  void'(kgl_seq_set("bypass", 0));
  void'(kgl_seq_set("disabled_crystal", DISABLED_RESIDUE));
  void'(kgl_seq_set("frame_period", 2048));
  void'(kgl_seq_set_block(LAST, "token", LAST_BLOCK_TOKEN));
  void'(kgl_seq_set_block(LAST, "coarse_offset", LAST_COARSE_OFFSET));
  u_bench.run_sequence("tables");
  u_bench.run_sequence("table_spot_check");
  u_bench.run_sequence("coinc");
  u_bench.run_sequence("blocks");
  u_bench.run_sequence("shadows");
  u_bench.wait_cycles(SETTLE_CYCLES);
  u_bench.run_sequence("run");

  // Amplitude sweep from 5% to 95% on both blocks, in step within a sample
  u_bench.link.set_profile(LINK_10G);
  u_bench.start_traffic("iso_sweep", $sformatf("rate.%0d=1", LAST), seed);
  u_bench.run_instants(SWEEP_INSTANTS);
  u_bench.stop_traffic();
  u_bench.drain_and_check();
  u_bench.reconcile_singles(chain_mask);
  u_bench.check_identity(1'b0);
  if (u_bench.counter_of(LAST, "admission_drop") == 0) begin
    u_bench.error($sformatf("block %0d lost no single to admission", LAST));
  end
  u_bench.finish(name);
endtask
