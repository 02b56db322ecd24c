// Dense singles and pairs on every block while the link takes beats only in short bursts
task automatic kgl_top_coinc_trickle_body();
  localparam int SETTLE_CYCLES = 4000;
  localparam int RUN_INSTANTS = 5000;
  localparam int ENERGY_SHIFT = 2;
  localparam real SAMPLE_RATE = 112.5e6;
  localparam int MEAN_SPACING = 40;
  localparam int MIN_SPACING = 26;
  localparam int PAIRS = 80;
  localparam longint unsigned LINK_PERIOD = 500;
  localparam longint unsigned LINK_OPEN = 49;
  localparam longint unsigned CYCLE_LIMIT = 1_000_000;

  // Random coincidences grow with the square of the block count, so the
  // window shrinks with it. At 20/64 sample on 16 blocks the records take
  // about the link's whole share on average. Poisson bunching then fills the
  // egress queues for whole stall periods, but the merge never stalls long
  // enough to refuse a single for buffer space, which the model cannot
  // predict.
  // The window of +window (the reset value 32 in kgl_top_coinc_trickle_wide)
  // is the input as first reported. There the merge stalls long enough to
  // refuse singles on most seeds, and the run fails the model comparison.
  localparam int WINDOW = 20 * 256 / (NUM_BLOCKS * NUM_BLOCKS);

  int window;
  int seed;
  int paired;
  int refused;
  string name;

  name = NUM_BLOCKS == 16 ? "tb_kgl_top_coinc_trickle" :
      $sformatf("tb_kgl_top_coinc_trickle%0d", NUM_BLOCKS);
  window = WINDOW;
  if ($value$plusargs("window=%d", window)) begin
    name = {name, "_wide"};
  end
  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();

  // Both windows with all pairs, and every block in bypass sending singles
  void'(kgl_seq_set("energy_shift", ENERGY_SHIFT));
  void'(kgl_seq_set("window", window));
  u_bench.run_sequence("coinc");
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);

  // tready is high for the last 49 cycles of every 500. The link's credit is
  // kept full, because its 10 Gb/s pacing would otherwise drop tready inside
  // those cycles as well.
  u_bench.link.stall_period = LINK_PERIOD;
  u_bench.link.stall_length = LINK_PERIOD - LINK_OPEN;
  u_bench.link.set_profile(LINK_STALL);
  fork
    forever begin
      @(negedge u_bench.clk);
      u_bench.link.credit = 2 * kgl_link::LINK_CYCLES;
    end
  join_none

  // Arrivals closer than the resolution are pushed back to it, so the mean
  // spacing stays that of the rate
  u_bench.run_sequence("run");
  u_bench.start_traffic("b2b_pairs", $sformatf(
                        "rate=%0.1f;resolution=%0d;pair_rate=%0.1f",
                        SAMPLE_RATE / MEAN_SPACING,
                        MIN_SPACING,
                        SAMPLE_RATE * PAIRS / RUN_INSTANTS
                        ), seed);
  u_bench.run_instants(RUN_INSTANTS);
  u_bench.stop_traffic();

  // Pulses of pairs that started inside the run
  paired = 0;
  for (int i = 0; i < kgl_wg_truth_count(u_bench.traffic_generator); i++) begin
    if (kgl_wg_truth_pair(
            u_bench.traffic_generator, i
        ) >= 0 && kgl_wg_truth_t0(
            u_bench.traffic_generator, i
        ) < real'(RUN_INSTANTS)) begin
      paired++;
    end
  end

  u_bench.drain_and_check();
  u_bench.reconcile_singles(u_bench.all_blocks());
  u_bench.check_identity(1'b0);
  refused = 0;
  for (int b = 0; b < NUM_BLOCKS; b++) begin
    refused += u_bench.counter_of(b, "buffer_full_drop");
  end
  if (refused != 0) begin
    u_bench.error(
        $sformatf(
        "%0d singles refused for buffer space, so the model cannot follow the run", refused));
  end
  $display("%0d pulses, %0d of them in pairs, gave %0d prompt and %0d delayed records",
           u_bench.total_injected(), paired, u_bench.packets[PACKET_PROMPT],
           u_bench.packets[PACKET_DELAYED]);
  u_bench.finish(name);
endtask
