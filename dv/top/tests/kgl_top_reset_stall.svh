// Reset with a packet half sent and tready low, then accesses and lane samples in the first cycle
if (1) begin : kgl_top_reset_stall
  localparam int RESET_CYCLES = 5;
  localparam int SETTLE_CYCLES = 4000;
  localparam int TRAFFIC_INSTANTS = 2000;
  localparam int SEARCH_LIMIT = 200_000;
  localparam int FORCED_CYCLES = 3;
  localparam int STALLED_CYCLES = 3000;
  localparam int AFTER_RESET_INSTANTS = 8000;
  localparam longint unsigned STALL_FOREVER = 1;
  localparam longint unsigned CYCLE_LIMIT = 800_000;

  int seed;
  int forced_code;
  int ticket[3];
  int rtl_error;
  int rtl_data;
  int model_error;
  int model_data;
  int value;
  int searched;
  int stalled_header;
  int stalled_beat;
  bit found;
  bit watching;
  int tvalid_seen;

  task automatic run();
    seed = test_seed();
    u_bench.setup(seed, CYCLE_LIMIT);
    u_bench.reset_chip(RESET_CYCLES);
    u_bench.wait_release();

    // Pairs on every block under random backpressure
    u_bench.link.set_profile(LINK_RANDOM);
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.run_sequence("run");
    u_bench.start_traffic("b2b_pairs", "pair_time=-1:1", seed + 100);
    u_bench.run_instants(TRAFFIC_INSTANTS + int'($urandom_range(500)));

    // A packet with at least one beat taken, tvalid high and tready low in the next cycle
    found = 1'b0;
    searched = 0;
    while (!found && searched < SEARCH_LIMIT) begin
      @(negedge u_bench.clk);
      searched++;
      found = u_bench.beat_index != 0 && u_bench.m_axis_tvalid && !u_bench.m_axis_tready;
    end
    if (!found) begin
      u_bench.error("no packet was half sent with tready low");
    end
    stalled_header = int'(u_bench.packet_header[63:60]);
    stalled_beat = u_bench.beat_index;

    // The sink stays stalled through reset, so the rest of the packet is never taken
    u_bench.link.stall_period = STALL_FOREVER;
    u_bench.link.stall_length = STALL_FOREVER + 1;
    u_bench.link.set_profile(LINK_STALL);
    u_bench.assert_reset();
    u_bench.restart_quiet();

    // Pulses of the old traffic in the cycles before it stopped belong to no run
    foreach (u_bench.injected[b]) u_bench.injected[b] = 0;
    u_bench.release_reset(RESET_CYCLES + int'($urandom_range(3)));
    $display("reset with beat %0d of a type %0d packet taken and tready low", stalled_beat,
             stalled_header);

    // Accesses and overrange samples from the first cycle after reset on
    forced_code = int'($urandom_range(1)) == 0 ? 0 : (1 << SAMPLE_WIDTH) - 1;
    u_bench.force_lanes(1'b1, 0, forced_code, FORCED_CYCLES);
    ticket[0] = u_bench.apb_post(ACCESS_READ, kgl_seq_global_address("time_lo"), 0, 0);
    ticket[1] = u_bench.apb_post(ACCESS_READ, kgl_seq_global_address("status"), 0, 0);
    ticket[2] = u_bench.apb_post(ACCESS_WRITE, kgl_seq_global_address("frame_period"), 'h40,
                                 STROBE_ALL);

    // Nothing is left to send, so tvalid stays low until the next run
    watching = 1'b1;
    tvalid_seen = 0;
    fork
      begin
        while (watching) begin
          @(posedge u_bench.clk);
          if (u_bench.m_axis_tvalid) begin
            tvalid_seen++;
          end
        end
      end
    join_none

    u_bench.apb_wait(ticket[0], rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_READ, kgl_seq_global_address("time_lo"), 0, 0, 1, rtl_error,
                         rtl_data, model_error, model_data);
    u_bench.apb_wait(ticket[1], rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_READ, kgl_seq_global_address("status"), 'h1, 0, 1, rtl_error,
                         rtl_data, model_error, model_data);
    u_bench.apb_wait(ticket[2], rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_WRITE, kgl_seq_global_address("frame_period"), 'h40, 0, 0,
                         rtl_error, rtl_data, model_error, model_data);
    if (u_bench.first_cycle_accesses != 1) begin
      u_bench.error($sformatf("%0d accesses started in the first cycle after reset, expected 1",
                              u_bench.first_cycle_accesses));
    end
    u_bench.read_register(kgl_seq_global_address("frame_period"), value);
    if (value != 'h40) begin
      u_bench.error($sformatf("FRAME_PERIOD %0h after a write issued at the end of reset", value));
    end
    u_bench.write_register(kgl_seq_global_address("frame_period"), 0, 0);
    u_bench.run_sequence("reset_values");
    u_bench.wait_cycles(STALLED_CYCLES);
    watching = 1'b0;
    if (tvalid_seen != 0) begin
      u_bench.error($sformatf("tvalid high in %0d cycles after reset with nothing to send",
                              tvalid_seen));
    end

    // A full run afterwards, with the identity on every block
    u_bench.link.set_profile(LINK_RANDOM);
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.run_sequence("run");
    u_bench.start_traffic("b2b_pairs", "pair_time=-1:1", seed + 200);
    u_bench.run_instants(AFTER_RESET_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.check_identity(1'b0);
    u_bench.finish("tb_kgl_top_reset_stall");
  endtask
end

task automatic kgl_top_reset_stall_body();
  kgl_top_reset_stall.run();
endtask
