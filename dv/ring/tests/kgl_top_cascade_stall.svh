// One chip's outputs stalled past the slack and then a silent peer, at the largest slack
`include "kgl_ring_fault_common.svh"

task automatic kgl_top_cascade_stall_body();
  localparam int SLACK = 255;
  localparam int STALL_CYCLES = 3 * SLACK * CYCLES_PER_SAMPLE;
  localparam int OUTPUT_STALL_CYCLES = 8000;
  localparam int RUN_INSTANTS = 1000;
  localparam int SILENT_INSTANTS = 2500;
  localparam longint unsigned CYCLE_LIMIT = 1_000_000;

  int seed;
  string options;
  fault_counts_t start_counts;
  fault_counts_t during;
  fault_counts_t end_counts;

  seed = test_seed();
  fault_setup(seed, CYCLE_LIMIT, POLICY_ALL_PAIRS, 1'b1, SLACK);
  set_links(100, seed == 2 ? 60 : 0, 0, 1);
  fault_own_view();
  fault_read(start_counts);

  options = "rate=150e3;pair_rate=2e6;pair_time=-1:1";
  sequence_both("run");
  start_both("b2b_pairs", options, options, seed);
  u_chip0.run_instants(RUN_INSTANTS);

  // Output stream of chip 0, which backs up into its ring merge
  fault_stall_output(0, OUTPUT_STALL_CYCLES);
  u_chip0.run_instants(RUN_INSTANTS);

  // Cascade output of chip 0 held, then released
  u_forward.hold_input = 1'b1;
  u_chip0.wait_cycles(STALL_CYCLES);
  fault_read(during);
  fault_expect_status(during, 1, STATUS_TIMEOUT, 1'b1, "cascade output stalled");
  u_forward.hold_input = 1'b0;
  u_chip0.run_instants(RUN_INSTANTS);

  // Silent peer: the link from chip 0 held at its far end until the traffic stops
  u_forward.hold_output = 1'b1;
  u_chip0.run_instants(SILENT_INSTANTS);
  fault_read(during);
  fault_expect_status(during, 1, STATUS_TIMEOUT, 1'b1, "silent peer");
  fault_expect_status(during, 1, STATUS_SPLIT, 1'b0, "silent peer");
  stop_both();
  u_forward.hold_output = 1'b0;

  fault_drain();
  fault_close_models();
  fault_read(end_counts);
  $display("%s", fault_text(end_counts, 0));
  $display("%s", fault_text(end_counts, 1));
  fault_check_balance(start_counts, end_counts, "stalls");
  fault_check_link(end_counts, "stalls");
  for (int chip = 0; chip < CHIPS; chip++) begin
    fault_expect_status(end_counts, chip, STATUS_SPLIT, 1'b0, "after the stalls");
    if (end_counts[chip][FAULT_PAIR_LOST] != 0) begin
      error($sformatf("chip %0d CASC_PAIR_LOST %0d under all pairs", chip,
                      end_counts[chip][FAULT_PAIR_LOST]));
    end
  end
  if (end_counts[1][FAULT_RX_LATE] + end_counts[1][FAULT_RX_LOST] == 0) begin
    error("chip 1 counted no late or lost single after stalls longer than the slack");
  end

  // The peer's stall must cost the healthy chip none of its own singles
  for (int b = 0; b < NUM_BLOCKS; b++) begin
    if (u_chip1.counter_of(b, "buffer_full_drop") != 0 || u_chip1.counter_of(b, "late_drop") != 0)
    begin
      error($sformatf("chip 1 block %0d: BUFFER_FULL_DROP %0d, LATE_DROP %0d", b,
                      u_chip1.counter_of(b, "buffer_full_drop"), u_chip1.counter_of(
                      b, "late_drop")));
    end
  end
  u_chip0.reconcile_singles(u_chip0.all_blocks());
  u_chip1.reconcile_singles(u_chip1.all_blocks());
  u_chip0.check_identity(1'b0);
  u_chip1.check_identity(1'b0);
  fault_check_order("stalls");
  finish_ring("tb_kgl_top_cascade_stall");
endtask
