// Reset values, register errors, accesses at the end of reset and reset in mid-traffic
if (1) begin : kgl_top_reset
  localparam int RESET_CYCLES = 7;
  localparam int OVERRANGE_CODE = 0;
  localparam int EDGE_CYCLES = 2;
  localparam int FRAME_PERIOD_VALUE = 'h40;
  localparam int SETTLE_CYCLES = 4000;
  localparam int TRAFFIC_INSTANTS = 6000;
  localparam int AFTER_RESET_INSTANTS = 8000;
  localparam longint unsigned CYCLE_LIMIT = 600_000;

  int seed;
  int value;
  int ticket;
  int rtl_error;
  int rtl_data;
  int model_error;
  int model_data;

  function automatic void check_first_cycle(input int expected);
    if (u_bench.first_cycle_accesses != expected) begin
      u_bench.error($sformatf("%0d accesses started in the first cycle after reset, expected %0d",
                              u_bench.first_cycle_accesses, expected));
    end
  endfunction

  task automatic run();
    seed = test_seed();
    u_bench.setup(seed, CYCLE_LIMIT);

    // Access and overrange samples in the first cycle after reset
    u_bench.reset_chip(RESET_CYCLES);
    u_bench.force_lanes(1'b1, 0, OVERRANGE_CODE, EDGE_CYCLES);
    u_bench.read_register(kgl_seq_global_address("ctrl"), value);
    check_first_cycle(1);

    // Reset values and every error case
    u_bench.run_sequence("reset_values");
    u_bench.run_sequence("errors");
    u_bench.run_sequence("reset_values");

    // Transfer pending when reset ends
    u_bench.apb_in_reset = 1'b1;
    u_bench.assert_reset();
    ticket = u_bench.apb_post(ACCESS_WRITE, kgl_seq_global_address("frame_period"),
                              FRAME_PERIOD_VALUE, STROBE_ALL);
    u_bench.release_reset(RESET_CYCLES);
    u_bench.apb_wait(ticket, rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_WRITE, kgl_seq_global_address("frame_period"), FRAME_PERIOD_VALUE,
                         0, 0, rtl_error, rtl_data, model_error, model_data);
    u_bench.apb_in_reset = 1'b0;
    u_bench.read_register(kgl_seq_global_address("frame_period"), value);
    if (value != FRAME_PERIOD_VALUE) begin
      u_bench.error($sformatf("FRAME_PERIOD %0h after a write pending over reset", value));
    end

    // Tables survive reset
    void'(kgl_seq_set("mask", 1));
    u_bench.run_sequence("tables");
    void'(kgl_seq_set("mask", u_bench.all_blocks()));

    // Traffic, then reset while it flows
    u_bench.link.set_profile(LINK_RANDOM);
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.run_sequence("run");
    u_bench.start_traffic("b2b_pairs", "pair_time=-1:1", seed + 100);
    u_bench.run_instants(TRAFFIC_INSTANTS + int'($urandom_range(200)));
    u_bench.reset_chip(RESET_CYCLES + int'($urandom_range(5)));

    // A write and overrange samples in the first cycle after that reset
    u_bench.force_lanes(1'b1, 0, OVERRANGE_CODE, EDGE_CYCLES);
    ticket = u_bench.apb_post(ACCESS_WRITE, kgl_seq_global_address("frame_period"),
                              FRAME_PERIOD_VALUE, STROBE_ALL);
    u_bench.apb_wait(ticket, rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_WRITE, kgl_seq_global_address("frame_period"), FRAME_PERIOD_VALUE,
                         0, 0, rtl_error, rtl_data, model_error, model_data);
    u_bench.read_register(kgl_seq_global_address("frame_period"), value);
    if (value != FRAME_PERIOD_VALUE) begin
      u_bench.error($sformatf("FRAME_PERIOD %0h after a write in the first cycle", value));
    end
    check_first_cycle(2);
    u_bench.write_register(kgl_seq_global_address("frame_period"), 0, 0);
    u_bench.run_sequence("reset_values");
    void'(kgl_seq_set("mask", 1));
    u_bench.run_sequence("table_spot_check");
    void'(kgl_seq_set("mask", u_bench.all_blocks()));

    // The chip works normally after the reset
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.run_sequence("run");
    u_bench.run_instants(AFTER_RESET_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.finish("tb_kgl_top_reset");
  endtask
end

task automatic kgl_top_reset_body();
  kgl_top_reset.run();
endtask
