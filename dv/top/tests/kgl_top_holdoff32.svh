// 32 blocks of 16-bit samples at the longest hold-off: no single is ever late
task automatic kgl_top_holdoff32_body();
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int HOLDOFF = 192;
  localparam int SETTLE_CYCLES = 6000;
  localparam int RUN_INSTANTS = 8000;
  localparam longint unsigned CYCLE_LIMIT = 600_000;

  int seed;

  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();
  void'(kgl_seq_set("holdoff", HOLDOFF));
  u_bench.run_sequence("coinc");
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);
  u_bench.link.set_profile(LINK_10G);
  u_bench.run_sequence("run");
  u_bench.start_traffic("b2b_pairs", "pair_time=-1:1", seed);
  u_bench.run_instants(RUN_INSTANTS);
  u_bench.stop_traffic();
  u_bench.drain_and_check();
  for (int b = 0; b < BLOCKS; b++) begin
    if (u_bench.counter_of(b, "late_drop") != 0) begin
      u_bench.error($sformatf("block %0d: %0d late singles", b, u_bench.counter_of(b, "late_drop")
                    ));
    end
  end
  u_bench.reconcile_singles(u_bench.all_blocks());
  u_bench.check_identity(1'b0);
  u_bench.finish("tb_kgl_top_holdoff32");
endtask
