// Long link stalls while the delayed window fills, and release of the backlog
task automatic kgl_top_backlog_body();
  localparam int SETTLE_CYCLES = 4000;
  localparam int RUN_INSTANTS = 30_000;
  localparam int DELAY = 1024;
  localparam longint unsigned STALL_PERIOD = 70_000;
  localparam longint unsigned STALL_LENGTH = 40_000;
  localparam longint unsigned CYCLE_LIMIT = 800_000;

  int seed;
  int queued;

  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();

  // Coincidences only, with the longest delay, so the stalls reach back into the merge
  void'(kgl_seq_set("delay", DELAY));
  void'(kgl_seq_set("run_singles", 0));
  void'(kgl_seq_set("frame_period", 2000));
  u_bench.run_sequence("coinc");
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);
  u_bench.link.stall_period = STALL_PERIOD;
  u_bench.link.stall_length = STALL_LENGTH;
  u_bench.link.set_profile(LINK_STALL);
  u_bench.run_sequence("run");
  u_bench.start_traffic("b2b_pairs", "pair_time=-1:1", seed);
  u_bench.run_instants(RUN_INSTANTS);
  u_bench.stop_traffic();
  u_bench.drain_and_check();
  u_bench.read_register(kgl_seq_global_address("prompts"), queued);
  $display("backlog: %0d prompt records queued in all", queued);
  u_bench.finish("tb_kgl_top_backlog");
endtask
