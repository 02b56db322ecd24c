// Per-channel gain, decay and threshold settings, and double MWD with its second decay, against the model
if (1) begin : kgl_top_channels
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int SETTLE_CYCLES = 6000;
  localparam int RUN_INSTANTS = 36_000;
  localparam int GAIN_LOW = 12_000;
  localparam int GAIN_HIGH = 24_000;
  localparam int INV_TAU_MATCHED = 13_059;
  localparam int INV_TAU_SPREAD = 1500;
  localparam int INV_TAU2_HIGH = 3000;
  localparam int THRESHOLD_LOW = 30;
  localparam int THRESHOLD_HIGH = 120;
  localparam int M2 = 8;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  int seed;
  int gain[BLOCKS][4];
  bit double_mwd[BLOCKS];

  // Thresholds are given at 14 bits, as the sequences scale them
  function automatic int scaled(input int value);
    return SAMPLE_WIDTH >= 14 ? value << (SAMPLE_WIDTH - 14) : value >> (14 - SAMPLE_WIDTH);
  endfunction

  // Every channel draws its own gain, both decays and its threshold. Every
  // third block runs double MWD.
  function automatic void configure();
    void'(kgl_seq_set("m2", M2));
    for (int b = 0; b < BLOCKS; b++) begin
      double_mwd[b] = b % 3 == 1;
      void'(kgl_seq_set_block(b, "double", int'(double_mwd[b])));
      for (int c = 0; c < 4; c++) begin
        gain[b][c] = int'($urandom_range(GAIN_HIGH, GAIN_LOW));
        void'(kgl_seq_set_block(b, $sformatf("gain%0d", c), gain[b][c]));
        void'(kgl_seq_set_block(b, $sformatf("inv_tau1_%0d", c), INV_TAU_MATCHED - INV_TAU_SPREAD
                                + int'($urandom_range(2 * INV_TAU_SPREAD))));
        void'(kgl_seq_set_block(b, $sformatf("inv_tau2_%0d", c), int'($urandom_range(INV_TAU2_HIGH
                                ))));
        void'(kgl_seq_set_block(b, $sformatf("threshold%0d", c), scaled(int'($urandom_range(
                                THRESHOLD_HIGH, THRESHOLD_LOW)))));
      end
    end
  endfunction

  task automatic run();
    seed = test_seed();
    u_bench.setup(seed, CYCLE_LIMIT);
    u_bench.reset_chip(4);
    u_bench.wait_release();
    configure();
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.link.set_profile(LINK_10G);
    u_bench.run_sequence("run");
    u_bench.start_traffic("b2b_pairs", "rate=200e3;pair_time=-1:1", seed);
    u_bench.run_instants(RUN_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.check_identity(1'b0);

    // Every block must have given singles, or its settings showed nothing
    for (int b = 0; b < BLOCKS; b++) begin
      $display("block %2d: %s MWD, gains %0d %0d %0d %0d, %0d singles accepted", b,
               double_mwd[b] ? "double" : "single", gain[b][0], gain[b][1], gain[b][2],
               gain[b][3], u_bench.counter_of(b, "accepted"));
      if (u_bench.counter_of(b, "accepted") == 0) begin
        u_bench.error($sformatf("block %0d accepted no single", b));
      end
    end
    u_bench.finish("tb_kgl_top_channels");
  endtask
end

task automatic kgl_top_channels_body();
  kgl_top_channels.run();
endtask
