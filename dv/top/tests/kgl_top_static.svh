// Run-static writes refused during and just after a run: output identical to a run without them
task automatic kgl_top_static_body();
  localparam int RUNS = 2;
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int SETTLE_CYCLES = 4000;
  localparam int RUN_INSTANTS = 10_000;
  localparam int AFTER_STOP_INSTANTS = 10;
  localparam longint unsigned CYCLE_LIMIT = 600_000;

  int seed;
  longint unsigned class_hash[RUNS][PACKET_TYPES];
  longint unsigned block_hash[RUNS][BLOCKS];
  int packets[RUNS][PACKET_TYPES];
  int counters[RUNS][int];

  seed = test_seed();
  for (int b = 0; b < BLOCKS; b++) begin
    u_bench.skew[b] = (b + 1) % 4;
  end
  u_bench.setup(seed, CYCLE_LIMIT);

  // The second run repeats the first with the writes in place of reads of the same registers
  for (int run = 0; run < RUNS; run++) begin
    u_bench.assert_reset();
    u_bench.restart_quiet();
    u_bench.release_reset(4);
    u_bench.wait_release();
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.run_sequence("sync_value");
    u_bench.pulse_sync();
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.link.set_profile(LINK_10G);
    u_bench.run_sequence("run");
    u_bench.start_traffic("b2b_pairs", "pair_time=-1:1", seed);
    u_bench.run_instants(RUN_INSTANTS / 2);
    u_bench.run_sequence(run == 0 ? "static_reads" : "static_refused");
    u_bench.run_instants(RUN_INSTANTS / 2);
    u_bench.stop_traffic();

    // Right after the run bit clears the chip is still busy
    u_bench.run_sequence("stop");
    u_bench.run_instants(AFTER_STOP_INSTANTS);
    u_bench.run_sequence(run == 0 ? "static_reads" : "static_refused");
    u_bench.drain_and_check();
    u_bench.run_sequence("shadows");

    class_hash[run] = u_bench.class_hash;
    block_hash[run] = u_bench.block_hash;
    packets[run] = u_bench.packets;
    counters[run] = u_bench.register_value;
  end

  for (int t = 0; t < PACKET_TYPES; t++) begin
    if (class_hash[0][t] != class_hash[1][t] || packets[0][t] != packets[1][t]) begin
      u_bench.error($sformatf(
                    "type %0d packets differ between the runs (%0d and %0d)",
                    t,
                    packets[0][t],
                    packets[1][t]
                    ));
    end
  end
  for (int b = 0; b < BLOCKS; b++) begin
    if (block_hash[0][b] != block_hash[1][b]) begin
      u_bench.error($sformatf("block %0d singles differ between the runs", b));
    end
  end
  foreach (counters[0][address]) begin
    if (!counters[1].exists(address) || counters[1][address] != counters[0][address]) begin
      u_bench.error($sformatf("register %04h differs between the runs", address));
    end
  end
  u_bench.finish("tb_kgl_top_static");
endtask
