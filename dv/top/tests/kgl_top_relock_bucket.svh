// Token bucket of a block whose lane loses its lock and locks again between two bursts of pulses
if (1) begin : kgl_top_relock_bucket
  // The block of kgl_top_relock, whose round end this test shares
  localparam int RELOCKED = 6;
  localparam int SETTLE_CYCLES = 4000;
  localparam longint unsigned CYCLE_LIMIT = 1_000_000;
  localparam int TOKEN_ADDRESS = 'h1000 + 'h100 * RELOCKED + 'h1C;
  localparam int ACCEPTED_OFFSET = 'h80;
  localparam int ADMISSION_DROP_OFFSET = 'h8C;
  localparam int TAG_ERRORS_OFFSET = 'hA8;

  // Rounds: the bucket settings, the pulses of the first burst and the tag
  // error after it. An error placed by the traffic comes the given cycles
  // after the traffic reaches 100 instants past the last pulse, which puts it
  // into each of the four slots in turn. An error placed by the hit comes the
  // given cycles after the instant in which the first burst's last hit leaves
  // the lane, so its single may still be on its way to admission. Those
  // offsets run past the time a single takes from the lane to admission. At
  // a rate of 64 (1/1024 token per sample) a bucket kept across the relock
  // would hold less than one token at the second burst.
  localparam int ROUNDS = 13;
  localparam int BY_TRAFFIC = 0;
  localparam int BY_HIT = 1;
  localparam int DEPTH[ROUNDS] = '{2, 3, 4, 5, 3, 3, 3, 3, 3, 3, 3, 3, 3};
  localparam int RATE[ROUNDS] = '{0, 0, 0, 0, 64, 0, 0, 0, 0, 0, 0, 0, 0};
  localparam int FIRST_PULSES[ROUNDS] = '{4, 5, 6, 7, 5, 4, 4, 4, 4, 4, 4, 3, 3};
  localparam int ERROR_KIND[ROUNDS] = '{0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1};
  localparam int ERROR_OFFSET[ROUNDS] = '{1, 2, 3, 0, 1, 0, 9, 21, 33, 45, 57, 0, 33};

  // Outcomes from the specification. Each burst starts with a full bucket,
  // and the rate refills less than one token over a burst. The first burst
  // of rounds 5 to 12 ends with a single whose hit left the lane before the
  // tag error, so it meets the level before the clear. In rounds 5 to 10
  // that single finds no token, and in rounds 11 and 12 it takes the last one.
  localparam int FIRST_ACCEPTED[ROUNDS] = '{2, 3, 4, 5, 3, 3, 3, 3, 3, 3, 3, 3, 3};
  localparam int SECOND_DROPPED = 2;

  // Pulse plan, in traffic instants
  localparam int FIRST_PULSE = 40;
  localparam int SPACING = 60;
  localparam int ERROR_AFTER = 100;
  localparam int SECOND_AFTER = 600;
  localparam int MID_READ_BEFORE = 100;
  localparam int TAIL = 60;
  localparam longint INSTANT = 4;

  // Lane bits by a variable, because every build compiles this test and the
  // smallest has no block 6
  int relocked = RELOCKED;
  int seed;
  int commit_address;
  int accepted_address;
  int dropped_address;

  function automatic int model_counter(int offset);
    return kgl_dpi_counter(u_bench.model, RELOCKED, offset);
  endfunction

  function automatic string pulses(int first, int count);
    string options = "";
    for (int i = 0; i < count; i++) begin
      options = {options, $sformatf(";pulse=%0d:%0d.3:0.5:0.7:0.5:0.5", RELOCKED, first + i * SPACING)};
    end
    return options;
  endfunction

  task automatic wait_traffic(int instant);
    while (u_bench.traffic_cycles < INSTANT * longint'(instant)) @(negedge u_bench.clk);
  endtask

  // ACCEPTED and ADMISSION_DROP of the quiet block, each read compared with the model
  task automatic read_outcomes(output int accepted, output int dropped);
    u_bench.read_register(accepted_address, accepted);
    u_bench.read_register(dropped_address, dropped);
  endtask

  task automatic round(int number);
    int depth = DEPTH[number];
    int first_pulses = FIRST_PULSES[number];
    int second_pulses = DEPTH[number] + SECOND_DROPPED;
    int last_first = FIRST_PULSE + (first_pulses - 1) * SPACING;
    int second_first = last_first + SECOND_AFTER;
    int outcomes;
    int tag_errors;
    int rtl_accepted[3];
    int rtl_dropped[3];
    int model_accepted[3];
    int model_dropped[3];
    string where;

    // New bucket settings, applied to the idle block
    u_bench.write_register(TOKEN_ADDRESS, (depth << 16) | RATE[number], 0);
    u_bench.write_register(commit_address, 1 << RELOCKED, 0);
    kgl_top_relock.finish_round(number);
    read_outcomes(rtl_accepted[0], rtl_dropped[0]);
    model_accepted[0] = model_counter(ACCEPTED_OFFSET);
    model_dropped[0] = model_counter(ADMISSION_DROP_OFFSET);
    tag_errors = model_counter(TAG_ERRORS_OFFSET);

    u_bench.start_traffic("poisson_8m",
                          {"rate=0", pulses(FIRST_PULSE, first_pulses), pulses(second_first,
                                                                                  second_pulses)},
                          seed + number);

    // One cycle with the lane valid low
    if (ERROR_KIND[number] == BY_TRAFFIC) begin
      wait_traffic(last_first + ERROR_AFTER);
      repeat (ERROR_OFFSET[number]) @(negedge u_bench.clk);
    end else begin
      outcomes = model_accepted[0] + model_dropped[0] + first_pulses;
      while (model_counter(ACCEPTED_OFFSET) + model_counter(ADMISSION_DROP_OFFSET) < outcomes) begin
        @(negedge u_bench.clk);
      end
      repeat (ERROR_OFFSET[number]) @(negedge u_bench.clk);
    end
    u_bench.lane_valid[relocked] = 1'b0;

    wait_traffic(second_first - MID_READ_BEFORE);
    read_outcomes(rtl_accepted[1], rtl_dropped[1]);
    model_accepted[1] = model_counter(ACCEPTED_OFFSET);
    model_dropped[1] = model_counter(ADMISSION_DROP_OFFSET);
    if (model_counter(TAG_ERRORS_OFFSET) != tag_errors + 1) begin
      u_bench.error($sformatf("round %0d: the model counts %0d tag errors, not one", number,
                              model_counter(TAG_ERRORS_OFFSET) - tag_errors));
    end

    wait_traffic(second_first + (second_pulses - 1) * SPACING + TAIL);
    u_bench.stop_traffic();
    u_bench.wait_idle();
    read_outcomes(rtl_accepted[2], rtl_dropped[2]);
    model_accepted[2] = model_counter(ACCEPTED_OFFSET);
    model_dropped[2] = model_counter(ADMISSION_DROP_OFFSET);

    // The model against the specification, burst by burst
    if (model_accepted[1] - model_accepted[0] != FIRST_ACCEPTED[number] ||
        model_dropped[1] - model_dropped[0] != first_pulses - FIRST_ACCEPTED[number] ||
        model_accepted[2] - model_accepted[1] != depth ||
        model_dropped[2] - model_dropped[1] != SECOND_DROPPED) begin
      u_bench.error($sformatf(
                    "round %0d: the model accepts %0d and %0d and drops %0d and %0d, the specification %0d and %0d, %0d and %0d",
                    number,
                    model_accepted[1] - model_accepted[0],
                    model_accepted[2] - model_accepted[1],
                    model_dropped[1] - model_dropped[0],
                    model_dropped[2] - model_dropped[1],
                    FIRST_ACCEPTED[number],
                    depth,
                    first_pulses - FIRST_ACCEPTED[number],
                    SECOND_DROPPED
                    ));
    end
    if (ERROR_KIND[number] == BY_HIT) where = "the last hit left the lane";
    else where = "100 instants after the last pulse";
    $display("round %0d: depth %0d, rate %0d, tag error %0d cycles after %s, first burst %0d accepted and %0d dropped (model %0d and %0d), second burst %0d and %0d (model %0d and %0d)",
             number, depth, RATE[number], ERROR_OFFSET[number], where,
             rtl_accepted[1] - rtl_accepted[0], rtl_dropped[1] - rtl_dropped[0],
             model_accepted[1] - model_accepted[0], model_dropped[1] - model_dropped[0],
             rtl_accepted[2] - rtl_accepted[1], rtl_dropped[2] - rtl_dropped[1],
             model_accepted[2] - model_accepted[1], model_dropped[2] - model_dropped[1]);
  endtask

  task automatic run();
    seed = test_seed();
    u_bench.setup(seed, CYCLE_LIMIT);
    commit_address = kgl_seq_global_address("commit");
    accepted_address = kgl_seq_counter_address(RELOCKED, "accepted");
    dropped_address = kgl_seq_counter_address(RELOCKED, "admission_drop");
    u_bench.reset_chip(4);
    u_bench.wait_release();

    void'(kgl_seq_set("mask", 1 << RELOCKED));
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.pulse_sync();
    u_bench.link.set_profile(LINK_10G);
    u_bench.run_sequence("run");

    for (int number = 0; number < ROUNDS; number++) begin
      round(number);
    end

    u_bench.drain_and_check();
    u_bench.reconcile_singles(1 << RELOCKED);
    u_bench.check_identity(1'b0);
    u_bench.finish("tb_kgl_top_relock_bucket");
  endtask
end

task automatic kgl_top_relock_bucket_body();
  kgl_top_relock_bucket.run();
endtask
