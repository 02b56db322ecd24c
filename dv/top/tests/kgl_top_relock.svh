// A commit to a block whose lane is unlocked and locks again around the start step, with singles in flight
if (1) begin : kgl_top_relock
  localparam int RELOCKED = 6;
  localparam int ROUNDS = 4;
  localparam int RELOCK_OFFSET[ROUNDS] = '{-1, 0, 1, 4};
  localparam int FRAME_PERIOD = 64;
  localparam int SETTLE_CYCLES = 4000;
  localparam int FIRST_PULSE = 600;
  localparam int ROUND_SPACING = 900;
  localparam int UNLOCK_LEAD = 12;
  localparam int COMMIT_LEAD = 8;
  localparam int QUIET_INSTANTS = 24;
  localparam int TAIL_INSTANTS = 1000;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int HOLDOFF_OFFSET = 'h0C;
  localparam int BASELINE_OFFSET = 'h10;
  localparam int HOLDOFF[2] = '{40, 24};
  localparam int BASELINE[2] = '{3, 2};
  localparam int ACCEPTED_OFFSET = 'h80;
  localparam int DEAD_TIME_OFFSET = 'hA4;
  localparam int STATE_IDLE = 1;
  localparam int POLL_LIMIT = 100;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  // Lane bits by a variable, because every build compiles this test and the
  // smallest has no block 6
  int relocked = RELOCKED;
  int seed;
  int commit_address;
  int ticket;
  int rtl_error;
  int rtl_data;
  int model_error;
  int model_data;
  int value;
  int accepted;
  int pending;
  int stable;
  int status;
  int status_address;
  int polls;
  int tag_errors;
  int drain_losses;
  int dead_after;
  int last_dead;
  longint boundary;
  longint start_count;
  longint count;
  string traffic;

  // Waits for the model's next frame boundary and returns the count its step loads.
  // At a falling edge the model has already run the cycle before, so its count
  // is the one of the cycle that the next rising edge samples.
  task automatic boundary_step(output longint count);
    int number;
    int first;
    void'(kgl_dpi_apb_read(u_bench.model, kgl_seq_global_address("frame_number"), first));
    do begin
      @(negedge u_bench.clk);
      void'(kgl_dpi_apb_read(u_bench.model, kgl_seq_global_address("frame_number"), number));
    end while (number == first);
    count = kgl_dpi_count(u_bench.model);
  endtask

  // Drain, apply and settle in the model, then in the chip, so every round
  // starts from a quiet block whatever the chip did in the last one. Then the
  // block's counters and status against the model. kgl_top_relock_drain
  // finishes its rounds here too.
  task automatic finish_round(int round);
    commit_address = kgl_seq_global_address("commit");
    status_address = kgl_seq_counter_address(RELOCKED, "status");
    stable = 0;
    last_dead = -1;
    while (stable < QUIET_INSTANTS) begin
      u_bench.run_instants(1);
      void'(kgl_dpi_apb_read(u_bench.model, commit_address, pending));
      dead_after = kgl_dpi_counter(u_bench.model, RELOCKED, DEAD_TIME_OFFSET);
      if (kgl_dpi_state(u_bench.model, RELOCKED) == STATE_IDLE && pending[RELOCKED] == 1'b0 &&
          dead_after == last_dead) begin
        stable++;
      end else begin
        stable = 0;
      end
      last_dead = dead_after;
    end
    polls = 0;
    do begin
      u_bench.apb_access(ACCESS_READ, commit_address, 0, 0, rtl_error, pending, model_error,
                         model_data);
      u_bench.apb_access(ACCESS_READ, status_address, 0, 0, rtl_error, status, model_error,
                         model_data);
      u_bench.run_instants(QUIET_INSTANTS);
      polls++;
    end while ((pending[RELOCKED] || status[2:0] != STATE_IDLE[2:0]) && polls < POLL_LIMIT);
    if (polls == POLL_LIMIT) begin
      u_bench.error($sformatf("round %0d: block %0d still busy with the commit, BLK_STATUS %03h",
                              round, RELOCKED, status));
    end

    u_bench.read_register(kgl_seq_counter_address(RELOCKED, "dead_time"), value);
    u_bench.read_register(kgl_seq_counter_address(RELOCKED, "tag_errors"), tag_errors);
    u_bench.read_register(kgl_seq_counter_address(RELOCKED, "drain_loss"), drain_losses);
    u_bench.read_register(status_address, status);
    u_bench.read_register(commit_address, pending);
  endtask

  task automatic run();
    seed = test_seed();
    u_bench.setup(seed, CYCLE_LIMIT);
    commit_address = kgl_seq_global_address("commit");
    status_address = kgl_seq_counter_address(RELOCKED, "status");
    u_bench.reset_chip(4);
    u_bench.wait_release();

    // Frames make the start step a boundary, well after the commit write
    void'(kgl_seq_set("frame_period", FRAME_PERIOD));
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);

    // The sync puts every lane's tag 0 on phase 0, so relocks fall on steps
    u_bench.pulse_sync();
    u_bench.link.set_profile(LINK_10G);
    u_bench.run_sequence("run");

    // Pairs among the other blocks. The relocked block gets one pulse per round,
    // from a pair with its neighbour, so no pulse of it falls near an unlocked
    // stretch and its single waits in the merge at the commit.
    traffic = $sformatf("pair_time=-1:1;rate.%0d=0;pair_blocks=%0d", RELOCKED,
                        u_bench.all_blocks() & ~(1 << RELOCKED));
    for (int round = 0; round < ROUNDS; round++) begin
      traffic = {
        traffic,
        $sformatf(";pair_burst=%0d:1:0.5:%0d", FIRST_PULSE + round * ROUND_SPACING, RELOCKED - 1)
      };
    end
    u_bench.start_traffic("b2b_pairs", traffic, seed);

    for (int round = 0; round < ROUNDS; round++) begin
      // The round's single is written into the buffer
      accepted = kgl_dpi_counter(u_bench.model, RELOCKED, ACCEPTED_OFFSET);
      while (u_bench.traffic_cycles < 4 * longint'(FIRST_PULSE) + 4 * longint'(round * ROUND_SPACING) ||
             kgl_dpi_counter(u_bench.model, RELOCKED, ACCEPTED_OFFSET) == accepted) begin
        @(posedge u_bench.clk);
      end
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * RELOCKED + HOLDOFF_OFFSET, HOLDOFF[round%2],
                             0);
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * RELOCKED + BASELINE_OFFSET,
                             BASELINE[round%2], 0);

      // The start step is the second boundary from here
      boundary_step(boundary);
      start_count = boundary + longint'(FRAME_PERIOD);
      while (kgl_dpi_count(u_bench.model) < start_count - longint'(UNLOCK_LEAD)) @(negedge u_bench.clk);

      // Lane held invalid from a tag 0 until the relock cycle, with the commit
      // written in between
      ticket = -1;
      forever begin
        count = kgl_dpi_count(u_bench.model);
        if (count == start_count + longint'(RELOCK_OFFSET[round])) begin
          break;
        end
        if (count == start_count - longint'(COMMIT_LEAD) && ticket < 0) begin
          ticket = u_bench.apb_post(ACCESS_WRITE, commit_address, 1 << RELOCKED, STROBE_ALL);
        end
        u_bench.lane_valid[relocked] = 1'b0;
        @(negedge u_bench.clk);
      end
      if (!u_bench.lane_valid[relocked] || u_bench.lane_tag[2*relocked+:2] != 2'd0) begin
        u_bench.error($sformatf("round %0d: the relock cycle carries valid %0b and tag %0d", round,
                                u_bench.lane_valid[relocked], u_bench.lane_tag[2*relocked+:2]));
      end
      if (kgl_dpi_counter(u_bench.model, RELOCKED, ACCEPTED_OFFSET) <=
          u_bench.singles_delivered[RELOCKED]) begin
        u_bench.error($sformatf("round %0d: no single of block %0d in flight", round, RELOCKED));
      end
      u_bench.apb_wait(ticket, rtl_error, rtl_data, model_error, model_data);
      u_bench.check_access(ACCESS_WRITE, commit_address, 1 << RELOCKED, 0, 0, rtl_error, rtl_data,
                           model_error, model_data);

      finish_round(round);
      $display("round %0d: relock %0d instants from the start step at count %0d, dead time %0d (model %0d), tag errors %0d, drain losses %0d",
               round, RELOCK_OFFSET[round], start_count, value, dead_after, tag_errors,
               drain_losses);
    end

    u_bench.run_instants(TAIL_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.check_identity(1'b0);
    u_bench.finish("tb_kgl_top_relock");
  endtask
end

task automatic kgl_top_relock_body();
  kgl_top_relock.run();
endtask
