// Stalls that end one sample before, at and one sample after the slack, at the smallest slack
`include "kgl_ring_fault_common.svh"

task automatic kgl_top_cascade_slack_edge_body();
  localparam int SLACK = 48;
  localparam int RUN_INSTANTS = 150;
  localparam int ROUNDS = 24;
  localparam longint unsigned CYCLE_LIMIT = 1_000_000;

  int seed;
  string options;
  fault_counts_t start_counts;
  fault_counts_t end_counts;

  seed = test_seed();
  fault_setup(seed, CYCLE_LIMIT, POLICY_ALL_PAIRS, 1'b1, SLACK);
  set_links(100, 0, 0, 1);
  fault_own_view();
  fault_read(start_counts);

  options = "rate=150e3;pair_rate=2e6;pair_time=-1:1";
  sequence_both("run");
  start_both("b2b_pairs", options, options, seed);
  u_chip0.run_instants(RUN_INSTANTS);

  // The stall length steps through slack - 1, slack and slack + 1 samples, on
  // the sending end of each link in turn and then at its receiving end
  for (int round = 0; round < ROUNDS; round++) begin
    int cycles;
    int chip;
    cycles = (SLACK + round % 3 - 1) * CYCLES_PER_SAMPLE;
    chip = (round / 3) % 2;
    if (round < ROUNDS / 2) begin
      fault_stall_cascade(chip, cycles);
    end else begin
      while (u_chip0.quiet_cycles % longint'(CYCLES_PER_SAMPLE) != 0) @(posedge clk);
      if (chip == 0) u_forward.hold_output = 1'b1;
      else u_back.hold_output = 1'b1;
      u_chip0.wait_cycles(cycles);
      u_forward.hold_output = 1'b0;
      u_back.hold_output = 1'b0;
    end
    u_chip0.run_instants(RUN_INSTANTS + seed * (round % 5));
  end
  stop_both();

  fault_drain();
  fault_close_models();
  fault_read(end_counts);
  $display("%s", fault_text(end_counts, 0));
  $display("%s", fault_text(end_counts, 1));
  fault_check_balance(start_counts, end_counts, "slack edge");
  fault_check_link(end_counts, "slack edge");
  for (int chip = 0; chip < CHIPS; chip++) begin
    fault_expect_status(end_counts, chip, STATUS_SPLIT, 1'b0, "after the stalls");
    if (end_counts[chip][FAULT_PAIR_LOST] != 0) begin
      error($sformatf("chip %0d CASC_PAIR_LOST %0d under all pairs", chip,
                      end_counts[chip][FAULT_PAIR_LOST]));
    end
  end
  u_chip0.reconcile_singles(u_chip0.all_blocks());
  u_chip1.reconcile_singles(u_chip1.all_blocks());
  u_chip0.check_identity(1'b0);
  u_chip1.check_identity(1'b0);
  fault_check_order("slack edge");
  finish_ring("tb_kgl_top_cascade_slack_edge");
endtask
