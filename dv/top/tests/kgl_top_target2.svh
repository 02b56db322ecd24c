// Target 2: 8 M Poisson singles/s on 16 blocks, accounting exact, then a throttled link
if (1) begin : kgl_top_target2
  localparam int BLOCKS = NUM_BLOCKS;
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
  longint injected_before;
  real phase_seconds;
  longint base_injected[BLOCKS];
  longint base_accepted[BLOCKS];
  longint base_pileup[BLOCKS];
  longint base_loss[BLOCKS];
  longint base_delivered[BLOCKS];
  longint base_list_drops[BLOCKS];

  function automatic longint counter(input int block, input string name);
    return longint'(unsigned'(u_bench.counter_of(block, name)));
  endfunction

  // Runs Poisson traffic until the given number of pulses has been injected
  task automatic run_pulses(input int pulses, input int profile, input int phase);
    longint instants;

    for (int b = 0; b < BLOCKS; b++) begin
      base_injected[b] = u_bench.injected[b];
      base_accepted[b] = counter(b, "accepted");
      base_pileup[b] = counter(b, "pileup");
      base_loss[b] = counter(b, "loss");
      base_delivered[b] = longint'(u_bench.singles_delivered[b]);
      base_list_drops[b] = counter(b, "singles_list_drop");
    end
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
    phase_seconds = real'(instants) / SAMPLE_RATE;
    u_bench.drain_and_check();
  endtask

  // Figures of one phase against the requirement
  task automatic report(input string link_name, input int required_singles);
    longint injected;
    longint accepted;
    longint pileup;
    longint loss;
    longint delivered;
    longint list_drops;
    real block_rate;
    real lowest;
    real highest;

    injected = 0;
    accepted = 0;
    pileup = 0;
    loss = 0;
    delivered = 0;
    list_drops = 0;
    lowest = 1.0e12;
    highest = 0.0;
    for (int b = 0; b < BLOCKS; b++) begin
      longint block_injected;
      block_injected = u_bench.injected[b] - base_injected[b];
      block_rate = real'(block_injected) / phase_seconds;
      lowest = block_rate < lowest ? block_rate : lowest;
      highest = block_rate > highest ? block_rate : highest;
      $display("block %2d: injected %0d, accepted %0d, pile-up %0d, other loss %0d, delivered %0d, list drops %0d",
               b, block_injected, counter(b, "accepted") - base_accepted[b],
               counter(b, "pileup") - base_pileup[b], counter(b, "loss") - base_loss[b],
               longint'(u_bench.singles_delivered[b]) - base_delivered[b],
               counter(b, "singles_list_drop") - base_list_drops[b]);
      injected += block_injected;
      accepted += counter(b, "accepted") - base_accepted[b];
      pileup += counter(b, "pileup") - base_pileup[b];
      loss += counter(b, "loss") - base_loss[b];
      delivered += longint'(u_bench.singles_delivered[b]) - base_delivered[b];
      list_drops += counter(b, "singles_list_drop") - base_list_drops[b];
    end
    $display("target 2, %s link: %0d pulses in %0.3f ms", link_name, injected,
             phase_seconds * 1.0e3);
    $display("target 2, %s link: Poisson rate %0.2f M/s measured, generator at the required %0.1f M/s",
             link_name, real'(injected) / phase_seconds / 1.0e6, REQUIRED_RATE / 1.0e6);
    $display("target 2, %s link: block rates %0.0f to %0.0f k/s measured, generator at the required %0.0f k/s",
             link_name, lowest / 1.0e3, highest / 1.0e3, REQUIRED_BLOCK_RATE / 1.0e3);
    if (required_singles > 0) begin
      $display("target 2, %s link: accepted singles %0d (required at least %0d)", link_name,
               accepted, required_singles);
    end else begin
      $display("target 2, %s link: accepted singles %0d", link_name, accepted);
    end
    $display("target 2, %s link: pile-up %0d, other losses %0d (required 0)", link_name, pileup,
             loss);
    $display("target 2, %s link: pulses not accounted for %0d (required 0)", link_name,
             injected - accepted - pileup - loss);
    $display("target 2, %s link: delivered %0d plus list drops %0d against accepted %0d", link_name,
             delivered, list_drops, accepted);
    if (accepted < longint'(required_singles)) begin
      u_bench.error($sformatf("%s link: %0d singles accepted, the run needs %0d", link_name,
                              accepted, required_singles));
    end
  endtask

  task automatic run();
    seed = test_seed();
    if (!$value$plusargs("singles=%d", singles)) begin
      singles = 10_000;
    end
    u_bench.setup(seed, CYCLE_LIMIT);
    u_bench.reset_chip(4);
    u_bench.wait_release();
    void'(kgl_seq_set("window", WINDOW));
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);

    // Full link, then a link too slow for the singles list
    run_pulses(singles + singles / PULSES_PER_LOSS, LINK_10G, 0);
    report("10 Gb/s", singles);
    u_bench.check_identity(1'b1);
    u_bench.reconcile_singles(u_bench.all_blocks());
    run_pulses(singles / 2, LINK_THROTTLED, 1);
    report("throttled", 0);
    u_bench.check_identity(1'b1);
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.finish("tb_kgl_top_target2");
  endtask
end

task automatic kgl_top_target2_body();
  kgl_top_target2.run();
endtask
