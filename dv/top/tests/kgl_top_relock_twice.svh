// Two tag errors of one block about 96 cycles apart, each followed by a relock
if (1) begin : kgl_top_relock_twice
  // The block of kgl_top_relock, whose round end this test shares
  localparam int RELOCKED = 6;
  localparam int SETTLE_CYCLES = 4000;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;
  localparam int TOKEN_ADDRESS = 'h1000 + 'h100 * RELOCKED + 'h1C;
  localparam int ACCEPTED_OFFSET = 'h80;
  localparam int ADMISSION_DROP_OFFSET = 'h8C;
  localparam int TAG_ERRORS_OFFSET = 'hA8;

  // Rounds: the second tag error comes FIRST_GAP + round cycles after the
  // first, which falls in slot (seed + round) % 4 of its instant. The relocks
  // then come 88 to 104 cycles apart, and 96 apart in four rounds of each
  // seed. The depth runs from 2 to 5 at rate 0.
  localparam int ROUNDS = 13;
  localparam int FIRST_GAP = 90;
  localparam int DEPTH_MIN = 2;
  localparam int DEPTHS = 4;
  localparam int CLOSE_RELOCKS = 96;

  // Outcome from the specification: the bucket is full after the relocks,
  // so the last two pulses find no token
  localparam int DROPPED = 2;

  // Pulse plan, in traffic instants. The pulses start about 2,000 cycles
  // after the second tag error, 60 instants apart, placed by the helpers of
  // kgl_top_relock_bucket.
  localparam int ERROR_INSTANT = 100;
  localparam int FIRST_PULSE = 625;
  localparam int TAIL = 60;

  // Lane bits by a variable, because every build compiles this test and the
  // smallest has no block 6
  int relocked = RELOCKED;
  int seed;
  int commit_address;
  int accepted_address;
  int dropped_address;
  int close_rounds;

  function automatic bit lane_tag_zero();
    return u_bench.lane_valid[relocked] && u_bench.lane_tag[2*relocked+:2] == 2'd0;
  endfunction

  // One cycle with the lane valid low in the given slot, and a second one the
  // given cycles later. Returns the cycles from the first relock to the second,
  // each on the next valid tag 0 after its error. Seen from a falling edge, the
  // lane signals are those of the next cycle.
  task automatic tag_errors(int slot, int gap, output int relock_gap);
    int first_relock = -1;
    int second_relock = -1;

    @(negedge u_bench.clk);
    while (u_bench.lane_tag[2*relocked+:2] != 2'(slot) || !u_bench.lane_valid[relocked]) begin
      @(negedge u_bench.clk);
    end
    u_bench.lane_valid[relocked] = 1'b0;

    for (int offset = 1; second_relock < 0; offset++) begin
      @(negedge u_bench.clk);
      if (offset == gap) begin
        u_bench.lane_valid[relocked] = 1'b0;
      end else if (lane_tag_zero() && first_relock < 0) begin
        first_relock = offset;
      end else if (lane_tag_zero() && offset > gap) begin
        second_relock = offset;
      end
    end
    relock_gap = second_relock - first_relock;
  endtask

  task automatic read_outcomes(output int accepted, output int dropped);
    u_bench.read_register(accepted_address, accepted);
    u_bench.read_register(dropped_address, dropped);
  endtask

  task automatic round(int number);
    int depth = DEPTH_MIN + number % DEPTHS;
    int slot = (seed + number) % 4;
    int gap = FIRST_GAP + number;
    int count = depth + DROPPED;
    int relock_gap;
    int tag_errors_before;
    int errors_counted;
    int rtl_accepted[2];
    int rtl_dropped[2];
    int model_accepted[2];
    int model_dropped[2];

    // Bucket of depth D, committed to the idle block and settled
    u_bench.write_register(TOKEN_ADDRESS, depth << 16, 0);
    u_bench.write_register(commit_address, 1 << RELOCKED, 0);
    kgl_top_relock.finish_round(number);
    read_outcomes(rtl_accepted[0], rtl_dropped[0]);
    model_accepted[0] = kgl_top_relock_bucket.model_counter(ACCEPTED_OFFSET);
    model_dropped[0] = kgl_top_relock_bucket.model_counter(ADMISSION_DROP_OFFSET);
    tag_errors_before = kgl_top_relock_bucket.model_counter(TAG_ERRORS_OFFSET);

    u_bench.start_traffic("poisson_8m",
                          {"rate=0", kgl_top_relock_bucket.pulses(FIRST_PULSE, count)},
                          seed + number);
    kgl_top_relock_bucket.wait_traffic(ERROR_INSTANT);
    tag_errors(slot, gap, relock_gap);
    if (relock_gap == CLOSE_RELOCKS) begin
      close_rounds++;
    end
    errors_counted = kgl_top_relock_bucket.model_counter(TAG_ERRORS_OFFSET) - tag_errors_before;
    if (errors_counted != 2) begin
      u_bench.error($sformatf("round %0d: the model counts %0d tag errors, not two", number,
                              errors_counted));
    end

    kgl_top_relock_bucket.wait_traffic(FIRST_PULSE + (count - 1) * kgl_top_relock_bucket.SPACING +
                                       TAIL);
    u_bench.stop_traffic();
    u_bench.wait_idle();
    read_outcomes(rtl_accepted[1], rtl_dropped[1]);
    model_accepted[1] = kgl_top_relock_bucket.model_counter(ACCEPTED_OFFSET);
    model_dropped[1] = kgl_top_relock_bucket.model_counter(ADMISSION_DROP_OFFSET);

    // The model against the specification
    if (model_accepted[1] - model_accepted[0] != depth ||
        model_dropped[1] - model_dropped[0] != DROPPED) begin
      u_bench.error($sformatf(
                    "round %0d: the model accepts %0d and drops %0d, the specification %0d and %0d",
                    number,
                    model_accepted[1] - model_accepted[0],
                    model_dropped[1] - model_dropped[0],
                    depth,
                    DROPPED
                    ));
    end
    $display("round %0d: depth %0d, first tag error in slot %0d, second %0d cycles later, relocks %0d cycles apart, %0d pulses: %0d accepted and %0d dropped (model %0d and %0d)",
             number, depth, slot, gap, relock_gap, count, rtl_accepted[1] - rtl_accepted[0],
             rtl_dropped[1] - rtl_dropped[0], model_accepted[1] - model_accepted[0],
             model_dropped[1] - model_dropped[0]);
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

    close_rounds = 0;
    for (int number = 0; number < ROUNDS; number++) begin
      round(number);
    end
    if (close_rounds == 0) begin
      u_bench.error("no round put the relocks 96 cycles apart");
    end

    u_bench.drain_and_check();
    u_bench.reconcile_singles(1 << RELOCKED);
    u_bench.check_identity(1'b0);
    u_bench.finish(NUM_BLOCKS == 16 ? "tb_kgl_top_relock_twice" :
                   $sformatf("tb_kgl_top_relock_twice%0d", NUM_BLOCKS));
  endtask
end

task automatic kgl_top_relock_twice_body();
  kgl_top_relock_twice.run();
endtask
