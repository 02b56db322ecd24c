// Target 2: 8 M Poisson singles/s on 16 blocks, accounting exact, then a throttled link
module tb_kgl_top_target2;
  import kgl_top_tb_pkg::*;

  localparam int BLOCKS = 16;
  localparam int SETTLE_CYCLES = 4000;
  localparam int CHECK_INSTANTS = 500;
  localparam int WINDOW = 32;
  localparam int PULSES_PER_LOSS = 6;
  localparam real SAMPLE_RATE = 112.5e6;
  localparam real REQUIRED_RATE = 8.0e6;
  localparam real REQUIRED_BLOCK_RATE = 500.0e3;
  localparam longint unsigned CYCLE_LIMIT = 20_000_000;

  int seed;
  int singles;
  longint start_instant;
  longint injected_before;

  kgl_top_bench u_bench ();

  // Runs Poisson traffic until the given number of pulses has been injected
  task automatic run_pulses(input int pulses, input int profile, input int phase);
    longint instants;
    real seconds;
    real rate;

    u_bench.link.set_profile_number(profile);
    u_bench.run_sequence("run");
    injected_before = u_bench.total_injected();
    u_bench.start_traffic("poisson_8m", "", seed * 2 + phase);
    instants = 0;
    while (u_bench.total_injected() - injected_before < longint'(pulses)) begin
      u_bench.run_instants(CHECK_INSTANTS);
      instants += longint'(CHECK_INSTANTS);
    end
    u_bench.stop_traffic();
    seconds = real'(instants) / SAMPLE_RATE;
    rate = real'(u_bench.total_injected() - injected_before) / seconds;
    $display("target 2 phase %0d: %0d pulses in %0.3f ms, %0.2f M/s (required %0.1f M/s)", phase,
             u_bench.total_injected() - injected_before, seconds * 1.0e3, rate / 1.0e6,
             REQUIRED_RATE / 1.0e6);
    u_bench.drain_and_check();
  endtask

  task automatic report();
    longint accepted;
    longint pileup;
    longint injected;
    accepted = 0;
    pileup   = 0;
    injected = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      $display("block %2d: injected %0d, accepted %0d, pile-up %0d, loss %0d, list drops %0d", b,
               u_bench.injected[b], u_bench.counter_of(b, "accepted"), u_bench.counter_of(b,
                                                                                          "pileup"
               ), u_bench.counter_of(b, "loss"), u_bench.counter_of(b, "singles_list_drop"));
      accepted += longint'(u_bench.counter_of(b, "accepted"));
      pileup += longint'(u_bench.counter_of(b, "pileup"));
      injected += u_bench.injected[b];
    end
    $display("target 2: injected %0d, accepted %0d, pile-up %0d, unaccounted %0d", injected,
             accepted, pileup, injected - accepted - pileup);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("singles=%d", singles)) begin
      singles = 10_000;
    end
    void'($urandom(seed));
    u_bench.setup(seed, CYCLE_LIMIT);
    u_bench.reset_chip(4);
    u_bench.wait_release();
    void'(kgl_seq_set("window", WINDOW));
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);

    // Full link, then a link too slow for the singles list
    run_pulses(singles + singles / PULSES_PER_LOSS, LINK_10G, 0);
    report();
    if (u_bench.packets[PACKET_SINGLE] < singles) begin
      u_bench.error(
          $sformatf(
          "only %0d singles delivered, the run needs %0d", u_bench.packets[PACKET_SINGLE], singles
          ));
    end
    u_bench.check_identity(1'b1);
    u_bench.reconcile_singles(u_bench.all_blocks());
    run_pulses(singles / 2, LINK_THROTTLED, 1);
    report();
    u_bench.check_identity(1'b1);
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.finish("tb_kgl_top_target2");
  end

endmodule
