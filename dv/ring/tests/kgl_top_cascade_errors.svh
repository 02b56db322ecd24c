// Bit errors, flipped tlast and cut packets on both links
`include "kgl_ring_fault_common.svh"

task automatic kgl_top_cascade_errors_body();
  localparam int RUN_INSTANTS = 600;
  localparam int ROUNDS = 6;
  localparam int ERROR_PPM = 3000;
  localparam longint unsigned CYCLE_LIMIT = 1_000_000;

  int seed;
  string options;
  fault_counts_t start_counts;
  fault_counts_t end_counts;
  longint damage;

  seed = test_seed();
  fault_setup(seed, CYCLE_LIMIT, POLICY_ALL_PAIRS, 1'b1, 64);
  set_links(seed == 2 ? 40 : 100, seed == 2 ? 60 : 0, 0, 1);
  fault_own_view();
  fault_read(start_counts);

  options = "rate=150e3;pair_rate=2e6;pair_time=-1:1";
  sequence_both("run");
  start_both("b2b_pairs", options, options, seed);
  u_chip0.run_instants(RUN_INSTANTS);

  // Random bit errors all along, and each round one flipped data bit, one cut
  // packet and one joined pair of packets on either link
  u_forward.data_error_ppm = ERROR_PPM;
  u_back.data_error_ppm = ERROR_PPM;
  for (int round = 0; round < ROUNDS; round++) begin
    u_forward.corrupt_beats += 1;
    u_back.corrupt_beats += 1;
    u_chip0.run_instants(RUN_INSTANTS / 3);
    if (round % 2 == 0) u_forward.cut_packets += 1;
    else u_back.cut_packets += 1;
    u_chip0.run_instants(RUN_INSTANTS / 3);
    if (round % 2 == 0) u_back.join_packets += 1;
    else u_forward.join_packets += 1;
    u_chip0.run_instants(RUN_INSTANTS / 3);
  end
  u_forward.data_error_ppm = 0;
  u_back.data_error_ppm = 0;
  u_chip0.run_instants(RUN_INSTANTS);
  stop_both();

  fault_drain();
  fault_close_models();
  fault_read(end_counts);
  $display("%s", fault_text(end_counts, 0));
  $display("%s", fault_text(end_counts, 1));
  $display("links: %0d and %0d bit errors, %0d and %0d cuts, %0d and %0d joins",
           u_forward.data_errors, u_back.data_errors, u_forward.cuts, u_back.cuts,
           u_forward.joins, u_back.joins);
  $display("receivers: %0d and %0d damaged packets, %0d and %0d numbers missing",
           fault_received(1, "bad"), fault_received(0, "bad"), fault_received(1, "lost"),
           fault_received(0, "lost"));
  fault_check_balance(start_counts, end_counts, "errors");
  fault_check_link(end_counts, "errors");

  // A bit error damages one packet, a cut makes two bad ones and a join one
  for (int chip = 0; chip < CHIPS; chip++) begin
    damage = chip == 1 ?
        longint'(u_forward.data_errors + 2 * u_forward.cuts + u_forward.joins) :
        longint'(u_back.data_errors + 2 * u_back.cuts + u_back.joins);
    if (fault_received(chip, "bad") == 0 || fault_received(chip, "bad") > damage) begin
      error($sformatf("chip %0d: %0d damaged packets delivered for %0d damage events", chip,
                      fault_received(chip, "bad"), damage));
    end
    fault_expect_status(end_counts, chip, STATUS_SPLIT, 1'b0, "after the errors");
    if (end_counts[chip][FAULT_PAIR_LOST] != 0) begin
      error($sformatf("chip %0d CASC_PAIR_LOST %0d under all pairs", chip,
                      end_counts[chip][FAULT_PAIR_LOST]));
    end
  end
  if (u_forward.cuts + u_back.cuts != longint'(ROUNDS) ||
      u_forward.joins + u_back.joins != longint'(ROUNDS)) begin
    error("the links made fewer cuts or joins than asked");
  end
  u_chip0.reconcile_singles(u_chip0.all_blocks());
  u_chip1.reconcile_singles(u_chip1.all_blocks());
  u_chip0.check_identity(1'b0);
  u_chip1.check_identity(1'b0);
  fault_check_order("errors");
  finish_ring("tb_kgl_top_cascade_errors");
endtask
