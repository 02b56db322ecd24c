// Both chips with pairs across the ring, at equal times and across the wrap, under the three policies
task automatic kgl_top_cascade_union_body(input string name = "tb_kgl_top_cascade_union");
  localparam int POLICIES = 3;
  localparam int SETTLE_CYCLES = 4000;
  localparam int RUN_INSTANTS = 5000;
  localparam int WRAP_LEAD_INSTANTS = 2500;
  localparam int SYNC_HIGH = 'hFFFF;
  localparam int ENERGY_LOW = 6000;
  localparam int ENERGY_HIGH = 24_000;
  localparam int FULL_ENERGY_HIGH = 'hFFFF;
  localparam int EXCLUDED = 2;
  localparam int LATE_OFFSET = 20;
  localparam int EARLY_OFFSET = 7;
  localparam longint unsigned CYCLE_LIMIT = 600_000;

  int seed;
  string options;
  string options_peer;

  seed = test_seed();
  setup_ring(seed, CYCLE_LIMIT);

  // Seed 1 has the longest latency, seed 2 a jittered latency and short stalls
  if (seed % 2 == 1) begin
    set_links(100, 0, 0, 1);
  end else begin
    set_links(30, 70, 3, 40);
  end

  // Equal times between a block and its twin on the other chip, except
  // where a coarse offset moves one of them, so both chips own cross pairs
  for (int chip = 0; chip < CHIPS; chip++) begin
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      int offset;
      offset = 0;
      if (chip == 0 && b % 4 == 1) offset = LATE_OFFSET;
      if (chip == 1 && b % 4 == 3) offset = EARLY_OFFSET;
      void'(kgl_seq_set_block(b, "coarse_offset", offset));
    end
    void'(kgl_seq_set("sync_low", -(WRAP_LEAD_INSTANTS)));
    void'(kgl_seq_set("sync_high", SYNC_HIGH));
    if (chip == 0) begin
      u_chip0.run_sequence("coinc");
      u_chip0.run_sequence("blocks");
      u_chip0.run_sequence("sync_value");
    end else begin
      u_chip1.run_sequence("coinc");
      u_chip1.run_sequence("blocks");
      u_chip1.run_sequence("sync_value");
    end
  end
  enable_cascade(0, 1'b1, 0);
  enable_cascade(1, 1'b1, 1);
  u_chip0.wait_cycles(SETTLE_CYCLES);

  // The generators of the two chips share their seed, so a block and its
  // twin see the same pulses. Odd blocks of chip 1 get their own arrivals
  // and keep only the pairs.
  options = "rate=150e3;pair_rate=2e6;pair_time=-1:1";
  options_peer = options;
  for (int b = 1; b < NUM_BLOCKS; b += 2) begin
    options_peer = {options_peer, $sformatf(";rate.%0d=180e3", b)};
  end

  for (int policy = 0; policy < POLICIES; policy++) begin
    void'(kgl_seq_set("policy", policy));
    void'(kgl_seq_set("energy_low", policy == 1 ? ENERGY_LOW : 0));
    void'(kgl_seq_set("energy_high", policy == 1 ? ENERGY_HIGH : FULL_ENERGY_HIGH));
    sequence_both("coinc");

    // Highest energy without one pair of twins, through the ring pair map
    if (policy == 2) begin
      allow_ring_pair(EXCLUDED, NUM_BLOCKS + EXCLUDED, 1'b0);
    end

    sync_both();
    sequence_both("run");
    start_both("b2b_pairs", options, options_peer, seed * POLICIES + policy);
    u_chip0.run_instants(RUN_INSTANTS);
    stop_both();
    drain_both();
    check_balance($sformatf("policy %0d", policy));
    $display("policy %0d: chip 0 %0d prompt and %0d delayed, chip 1 %0d prompt and %0d delayed",
             policy, u_chip0.packets[PACKET_PROMPT], u_chip0.packets[PACKET_DELAYED],
             u_chip1.packets[PACKET_PROMPT], u_chip1.packets[PACKET_DELAYED]);
  end
  u_chip0.reconcile_singles(u_chip0.all_blocks());
  u_chip1.reconcile_singles(u_chip1.all_blocks());
  u_chip0.check_identity(1'b0);
  u_chip1.check_identity(1'b0);
  finish_ring(name);
endtask
