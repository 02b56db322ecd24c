// Singles of the two chips in strict alternation at 8 M singles/s per chip
task automatic kgl_top_cascade_alternate_body();
  localparam int SETTLE_CYCLES = 4000;
  localparam int RUN_INSTANTS = 8000;
  localparam int STEP_SAMPLES = 7;
  localparam int INSTANT_CYCLES = 4;
  localparam longint unsigned CYCLE_LIMIT = 400_000;

  int seed;
  string options;

  seed = test_seed();
  setup_ring(seed, CYCLE_LIMIT);
  set_links(100, 0, 0, 1);
  sequence_both("coinc");
  sequence_both("blocks");
  enable_cascade(0, 1'b1, 0);
  enable_cascade(1, 1'b1, 1);
  u_chip0.wait_cycles(SETTLE_CYCLES);
  sync_both();

  // Every block pulses once per 14*NUM_BLOCKS samples, and the lanes are
  // shifted so that ring block 2b + chip follows 7 samples after the one
  // before it: chip 0, chip 1, chip 0 and so on, one single per 14 samples
  // on each chip.
  for (int b = 0; b < NUM_BLOCKS; b++) begin
    u_chip0.lane_delay[b] = (2 * b) * STEP_SAMPLES * INSTANT_CYCLES;
    u_chip1.lane_delay[b] = (2 * b + 1) * STEP_SAMPLES * INSTANT_CYCLES;
  end
  options = $sformatf("spacing=%0d;amplitude=fixed:0.5;position=fixed:0.3:0.6",
                      2 * STEP_SAMPLES * NUM_BLOCKS);

  sequence_both("run");
  start_both("poisson_8m", options, options, seed);
  u_chip0.run_instants(RUN_INSTANTS);
  stop_both();
  drain_both();
  check_balance("alternation");
  u_chip0.reconcile_singles(u_chip0.all_blocks());
  u_chip1.reconcile_singles(u_chip1.all_blocks());
  u_chip0.check_identity(1'b1);
  u_chip1.check_identity(1'b1);
  finish_ring("tb_kgl_top_cascade_alternate");
endtask
