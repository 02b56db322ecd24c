// Pile-up flagged on odd blocks and rejected on even ones, against the model and the pulse identity
if (1) begin : kgl_top_reject
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int SETTLE_CYCLES = 4000;
  localparam int RUN_INSTANTS = 36_000;
  localparam int PILEUP_FLAG_BIT = 23;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  int seed;
  int flagged[BLOCKS];

  function automatic bit rejects(input int block);
    return block % 2 == 0;
  endfunction

  // Delivered singles of each block that carry the pile-up flag
  function automatic void count_flags();
    for (int b = 0; b < BLOCKS; b++) begin
      flagged[b] = 0;
      for (int i = 0; i + 1 < u_log.singles[0][b].size(); i += 2) begin
        if (u_log.singles[0][b][i][PILEUP_FLAG_BIT]) begin
          flagged[b]++;
        end
      end
    end
  endfunction

  task automatic run();
    seed = test_seed();
    u_bench.setup(seed, CYCLE_LIMIT);
    u_bench.reset_chip(4);
    u_bench.wait_release();
    for (int b = 0; b < BLOCKS; b++) begin
      void'(kgl_seq_set_block(b, "reject", int'(rejects(b))));
    end
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.link.set_profile(LINK_10G);
    u_log.start(0);
    u_bench.run_sequence("run");

    // A second pulse 9 to 18 instants after two arrivals in five, beyond the
    // pulse-pair resolution and inside the hold-off, so it piles up on the hit
    u_bench.start_traffic("b2b_pairs", "rate=300e3;pair_time=-1:1;follow=0.4;follow_gap=9:18",
                          seed);
    u_bench.run_instants(RUN_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    u_log.stop();
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.check_identity(1'b0);

    // Rejected hits never reach the stream, flagged ones do
    count_flags();
    for (int b = 0; b < BLOCKS; b++) begin
      $display("block %2d (%s): %0d pile-up, %0d accepted, %0d delivered with the pile-up flag", b,
               rejects(b) ? "reject" : "flag", u_bench.counter_of(b, "pileup"),
               u_bench.counter_of(b, "accepted"), flagged[b]);
      if (u_bench.counter_of(b, "pileup") == 0) begin
        u_bench.error($sformatf("block %0d counted no pile-up", b));
      end
      if (rejects(b) && flagged[b] != 0) begin
        u_bench.error($sformatf("block %0d rejects pile-up but delivered %0d flagged singles", b,
                                flagged[b]));
      end
      if (!rejects(b) && flagged[b] == 0) begin
        u_bench.error($sformatf("block %0d flags pile-up but delivered no flagged single", b));
      end
    end
    u_bench.finish("tb_kgl_top_reject");
  endtask
end

task automatic kgl_top_reject_body();
  kgl_top_reject.run();
endtask
