// Sync in every state, equal times from two blocks, and the time base wrapping inside windows
if (1) begin : kgl_top_time
  localparam int EQUAL_A = 2;
  localparam int EQUAL_B = 9;
  localparam int SETTLE_CYCLES = 4000;
  localparam int WRAP_LEAD_INSTANTS = 3000;
  localparam int RUN_INSTANTS = 8000;
  localparam int IN_FLIGHT_INSTANTS = 20;
  localparam int SYNC_HIGH = 'hFFFF;
  localparam longint unsigned CYCLE_LIMIT = 600_000;

  int seed;
  int time_low;
  int time_high;
  int ignored;

  task automatic read_time();
    u_bench.read_register(kgl_seq_global_address("time_lo"), time_low);
    u_bench.read_register(kgl_seq_global_address("time_hi"), time_high);
    $display("time base %04h_%08h", time_high, time_low);
  endtask

  task automatic run();
    seed = test_seed();

    // Skewed lanes, so blocks see their channel-0 samples in different cycles
    for (int b = 0; b < 16; b++) begin
      u_bench.skew[b] = b % 4;
    end
    u_bench.setup(seed, CYCLE_LIMIT);
    u_bench.reset_chip(4);
    u_bench.wait_release();

    // Sync while idle, to just before the 48-bit wrap
    void'(kgl_seq_set("sync_low", -(WRAP_LEAD_INSTANTS)));
    void'(kgl_seq_set("sync_high", SYNC_HIGH));
    u_bench.run_sequence("sync_value");
    read_time();
    u_bench.pulse_sync();
    read_time();

    // Equal pulses on two blocks, other blocks Poisson
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.run_sequence("run");
    u_bench.start_traffic("poisson_8m", $sformatf(
                          {
                            "rate=50e3;rate.%0d=0;rate.%0d=0;pair=fixed:%0d:%0d;",
                            "pair_rate=300e3;pair_time=0:0;sigma.%0d=0;sigma.%0d=0;",
                            "position=fixed:0.3:0.6;amplitude=fixed:0.5"
                          },
                          EQUAL_A,
                          EQUAL_B,
                          EQUAL_A,
                          EQUAL_B,
                          EQUAL_A,
                          EQUAL_B
                          ), seed);

    // Sync during the run is ignored
    u_bench.run_instants(RUN_INSTANTS / 2);
    u_bench.pulse_sync();
    u_bench.run_instants(RUN_INSTANTS / 2);
    read_time();

    // Sync after the run with singles in flight is ignored
    u_bench.stop_traffic();
    u_bench.run_sequence("stop");
    u_bench.run_instants(IN_FLIGHT_INSTANTS);
    u_bench.pulse_sync();
    u_bench.drain_and_check();

    // Sync when idle again is accepted
    void'(kgl_seq_set("sync_low", 'h1234_5678));
    void'(kgl_seq_set("sync_high", 'h9ABC));
    u_bench.run_sequence("sync_value");
    u_bench.pulse_sync();
    read_time();
    u_bench.read_register(kgl_seq_global_address("syncs_ignored"), ignored);
    if (ignored != 2) begin
      u_bench.error($sformatf("SYNCS_IGNORED %0d, expected 2", ignored));
    end
    u_bench.finish("tb_kgl_top_time");
  endtask
end

task automatic kgl_top_time_body();
  kgl_top_time.run();
endtask
