// Pending bit and shadow write in the cycles around the apply of a drain by instants whose lane locks again before it
if (1) begin : kgl_top_relock_apply_cycle
  localparam int BLOCK = 2;
  localparam int CHANNELS = 4;
  localparam int SETTLE_CYCLES = 4000;
  localparam longint INSTANT = 4;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  // Cycles after t0(D): the apply, the lock loss in slot 1 of instant D + 8
  // and the relock on a tag 0 of cycle t0(D) + 121 + phase, which puts
  // channel 3 of the last drain instant in t0(D) + 124 + phase. Phase -1
  // keeps the lock.
  localparam longint APPLY_AFTER = 126;
  localparam longint LOSS_AFTER = 33;
  localparam longint RELOCK_AFTER = 121;
  localparam int FIRST_PHASE = -1;
  localparam int LAST_PHASE = 3;

  // Round kinds: the cycle of a read, the first access cycle in which it
  // samples the register, and of a BASELINE write, the cycle in which it
  // completes, both against the apply cycle. A read that samples in the apply
  // cycle itself is printed, not compared, and no write completes in the
  // cycle before the apply or in it, because the specification leaves those
  // cases open.
  localparam int KINDS = 7;
  localparam int NONE = 99;
  localparam int READ_OFFSET[KINDS] = '{-2, -1, 0, 1, 2, NONE, NONE};
  localparam int WRITE_OFFSET[KINDS] = '{NONE, NONE, -2, -2, -2, 1, 2};
  localparam int OPEN_READ = 0;
  localparam int LAST_TAKEN = -2;

  // A settle with B = 4 lasts about 300 instants, one with B = 2 about 110
  localparam int BASELINE_COMMIT = 2;
  localparam int BASELINE_NEAR = 4;
  localparam longint LONG_SETTLE_INSTANTS = 200;

  localparam int BASELINE_ADDRESS = 'h1000 + 'h100 * BLOCK + 'h10;
  localparam int STATUS_PENDING_BIT = 1;
  localparam int BLK_STATUS_PENDING_BIT = 8;
  localparam int STATE_IDLE = 1;
  localparam int STATE_DRAIN = 3;
  localparam int STATE_SETTLE = 4;
  localparam int DEAD_TIME_OFFSET = 'hA4;
  localparam int TAG_ERRORS_OFFSET = 'hA8;
  localparam int QUIET_INSTANTS = 24;
  localparam int POLL_LIMIT = 100;

  int seed;
  int pedestal[CHANNELS];
  int commit_address;
  int status_address;
  int blk_status_address;
  int reads_compared;
  int reads_open;
  int writes_taken;
  int relocks;
  bit pending_at[longint];
  int phase_at[longint];

  // Lane schedule: tag 0 in cycle tag_base and every fourth cycle after it,
  // valid low from gap_first up to gap_end, and tag 0 again in gap_end
  longint tag_base = 0;
  longint gap_first = -1;
  longint gap_end = -1;

  // The cycle that the next rising edge samples, seen from a falling edge
  function automatic longint next_cycle();
    return longint'(u_bench.cycle) + 1;
  endfunction

  function automatic int tag_at(longint at);
    longint base = (gap_end >= 0 && at >= gap_end) ? gap_end : tag_base;
    return int'(((at - base) % INSTANT + INSTANT) % INSTANT);
  endfunction

  function automatic bit valid_at(longint at);
    return !(gap_first >= 0 && at >= gap_first && at < gap_end);
  endfunction

  // Drives the block's lane with its pedestals and records, for every cycle,
  // the model's pending bit and time base phase in that cycle
  task automatic drive_lane();
    int pending;
    forever begin
      longint at;
      int tag;
      @(negedge u_bench.clk);
      at  = next_cycle();
      tag = tag_at(at);
      u_bench.lane_valid[BLOCK] = valid_at(at);
      u_bench.lane_tag[2*BLOCK+:2] = 2'(tag);
      u_bench.lane_sample[BLOCK*SAMPLE_WIDTH+:SAMPLE_WIDTH] = SAMPLE_WIDTH'(pedestal[tag]);
      void'(kgl_dpi_apb_read(u_bench.model, commit_address, pending));
      pending_at[at] = pending[BLOCK];
      phase_at[at] = kgl_dpi_phase(u_bench.model);
    end
  endtask

  function automatic string offset_text(int offset);
    if (offset == NONE) return "none";
    if (offset == 0) return "A";
    return offset < 0 ? $sformatf("A - %0d", -offset) : $sformatf("A + %0d", offset);
  endfunction

  task automatic wait_for(longint at);
    while (next_cycle() < at) @(negedge u_bench.clk);
    if (next_cycle() != at) u_bench.error($sformatf("cycle %0d passed unseen", at));
  endtask

  // The read of one round, by the register it goes to
  function automatic int read_address(int round);
    case (round % 3)
      0: return commit_address;
      1: return status_address;
      default: return blk_status_address;
    endcase
  endfunction

  function automatic int pending_bit(int round);
    case (round % 3)
      0: return BLOCK;
      1: return STATUS_PENDING_BIT;
      default: return BLK_STATUS_PENDING_BIT;
    endcase
  endfunction

  // Model and chip back to an idle block, then its counters and registers
  task automatic finish_round(int round);
    int stable = 0;
    int last_dead = -1;
    int polls = 0;
    int pending;
    int status;
    int value;
    int rtl_error;
    int model_error;
    int model_data;
    while (stable < QUIET_INSTANTS) begin
      int dead;
      u_bench.run_instants(1);
      dead = kgl_dpi_counter(u_bench.model, BLOCK, DEAD_TIME_OFFSET);
      void'(kgl_dpi_apb_read(u_bench.model, commit_address, pending));
      if (kgl_dpi_state(u_bench.model, BLOCK) == STATE_IDLE && pending == 0 && dead == last_dead) begin
        stable++;
      end else begin
        stable = 0;
      end
      last_dead = dead;
    end
    do begin
      u_bench.apb_access(ACCESS_READ, commit_address, 0, 0, rtl_error, pending, model_error,
                         model_data);
      u_bench.apb_access(ACCESS_READ, blk_status_address, 0, 0, rtl_error, status, model_error,
                         model_data);
      u_bench.run_instants(QUIET_INSTANTS);
      polls++;
    end while ((pending != 0 || status[2:0] != STATE_IDLE[2:0]) && polls < POLL_LIMIT);
    if (polls == POLL_LIMIT) begin
      u_bench.error($sformatf("round %0d: block %0d still busy with the commit, BLK_STATUS %03h",
                              round, BLOCK, status));
    end
    u_bench.read_register(kgl_seq_counter_address(BLOCK, "dead_time"), value);
    u_bench.read_register(kgl_seq_counter_address(BLOCK, "tag_errors"), value);
    u_bench.read_register(kgl_seq_counter_address(BLOCK, "drain_loss"), value);
    u_bench.read_register(blk_status_address, value);
    u_bench.read_register(commit_address, value);
    u_bench.read_register(BASELINE_ADDRESS, value);
  endtask

  task automatic run_round(int index, int phase, int kind);
    int ticket;
    int read_ticket = -1;
    int write_ticket = -1;
    int rtl_error;
    int rtl_data;
    int model_error;
    int model_data;
    int expected;
    longint written;
    longint step;
    longint decide;
    longint first;
    longint apply;
    longint read_post = -1;
    longint write_post = -1;
    longint settle_cycles = 0;
    bit taken;

    u_bench.write_register(BASELINE_ADDRESS, BASELINE_COMMIT, 0);
    ticket = u_bench.apb_post(ACCESS_WRITE, commit_address, 1 << BLOCK, STROBE_ALL);
    u_bench.apb_wait(ticket, rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_WRITE, commit_address, 1 << BLOCK, 0, 0, rtl_error, rtl_data,
                         model_error, model_data);
    written = longint'(u_bench.apb_cycle(ticket));

    // The start step S is the first step after the write, and instant D the
    // first whose channel 3 comes in S + 3 or later
    step = written + 1;
    while ((phase_at[written] + int'(step - written)) % 4 != 0) step++;
    decide = step + 3;
    while (tag_at(decide) != CHANNELS - 1) decide++;
    first = decide - longint'(CHANNELS) + 1;
    apply = first + APPLY_AFTER;
    if (phase >= 0) begin
      gap_first = first + LOSS_AFTER;
      gap_end   = first + RELOCK_AFTER + longint'(phase);
    end
    if (READ_OFFSET[kind] != NONE) read_post = apply + longint'(READ_OFFSET[kind]) - 2;
    if (WRITE_OFFSET[kind] != NONE) write_post = apply + longint'(WRITE_OFFSET[kind]) - 4;

    // The model enters the drain with channel 3 of D
    wait_for(decide);
    if (kgl_dpi_state(u_bench.model, BLOCK) == STATE_DRAIN) begin
      u_bench.error($sformatf("round %0d: the model drains before instant D", index));
    end
    wait_for(decide + 1);
    if (kgl_dpi_state(u_bench.model, BLOCK) != STATE_DRAIN) begin
      u_bench.error($sformatf("round %0d: the model does not drain from instant D", index));
    end

    // A read samples in its first access cycle, two cycles before it completes
    while (next_cycle() <= apply + 2 || next_cycle() <= read_post || next_cycle() <= write_post) begin
      if (next_cycle() == write_post) begin
        write_ticket = u_bench.apb_post(ACCESS_WRITE, BASELINE_ADDRESS, BASELINE_NEAR, STROBE_ALL);
      end
      if (next_cycle() == read_post) begin
        read_ticket = u_bench.apb_post(ACCESS_READ, read_address(index), 0, 0);
      end
      @(negedge u_bench.clk);
    end

    // The model's pending bit from the specification
    if (!pending_at[apply-2] || !pending_at[apply-1] || pending_at[apply+1] || pending_at[apply+2]) begin
      u_bench.error($sformatf(
                    "round %0d: the model's pending bit in cycles A - 2 to A + 2 is %0b%0b%0b%0b%0b",
                    index,
                    pending_at[apply-2],
                    pending_at[apply-1],
                    pending_at[apply],
                    pending_at[apply+1],
                    pending_at[apply+2]
                    ));
    end

    if (write_ticket >= 0) begin
      u_bench.apb_wait(write_ticket, rtl_error, rtl_data, model_error, model_data);
      u_bench.check_access(ACCESS_WRITE, BASELINE_ADDRESS, BASELINE_NEAR, 0, 0, rtl_error,
                           rtl_data, model_error, model_data);
      if (longint'(u_bench.apb_cycle(write_ticket)) != write_post + 4) begin
        u_bench.error($sformatf("round %0d: write completed in cycle %0d, planned %0d", index,
                                u_bench.apb_cycle(write_ticket), write_post + 4));
      end
    end
    if (read_ticket >= 0) begin
      longint sampled;
      u_bench.apb_wait(read_ticket, rtl_error, rtl_data, model_error, model_data);
      sampled = longint'(u_bench.apb_cycle(read_ticket)) - 2;
      expected = int'(pending_at[sampled]);
      if (sampled != read_post + 2) begin
        u_bench.error($sformatf("round %0d: read sampled in cycle %0d, planned %0d", index,
                                sampled, read_post + 2));
      end
      if (rtl_error != 0) begin
        u_bench.error($sformatf("round %0d: read of %04h with pslverr", index, read_address(index)
                      ));
      end else if (READ_OFFSET[kind] == OPEN_READ) begin
        reads_open++;
        $display("round %0d: read of %04h sampled in the apply cycle shows pending %0b (not compared)",
                 index, read_address(index), rtl_data[pending_bit(index)]);
      end else begin
        reads_compared++;
        if (rtl_data[pending_bit(index)] != expected[0]) begin
          u_bench.error($sformatf(
                        "round %0d, relock phase %0d: read of %04h sampled in %s shows pending %0b, expected %0b",
                        index,
                        phase,
                        read_address(index),
                        offset_text(READ_OFFSET[kind]),
                        rtl_data[pending_bit(index)],
                        expected[0]
                        ));
        end
      end
    end

    // The model's settle shows which BASELINE it applied
    while (kgl_dpi_state(u_bench.model, BLOCK) != STATE_IDLE) begin
      if (kgl_dpi_state(u_bench.model, BLOCK) == STATE_SETTLE) settle_cycles++;
      @(negedge u_bench.clk);
    end
    taken = settle_cycles > INSTANT * LONG_SETTLE_INSTANTS;
    if (WRITE_OFFSET[kind] != NONE && taken != (WRITE_OFFSET[kind] <= LAST_TAKEN)) begin
      u_bench.error($sformatf("round %0d: the model %s the write that completes in %s", index,
                              taken ? "takes" : "misses", offset_text(WRITE_OFFSET[kind])));
    end
    if (WRITE_OFFSET[kind] == NONE && taken) begin
      u_bench.error($sformatf("round %0d: the model settles with an unwritten BASELINE", index));
    end
    writes_taken += int'(taken);
    finish_round(index);
    relocks += int'(phase >= 0);
    if (kgl_dpi_counter(u_bench.model, BLOCK, TAG_ERRORS_OFFSET) != relocks) begin
      u_bench.error($sformatf("round %0d: the model counts %0d tag errors after %0d relocks", index,
                              kgl_dpi_counter(u_bench.model, BLOCK, TAG_ERRORS_OFFSET), relocks));
    end
    $display("round %0d: relock phase %0d, t0(D) in cycle %0d, apply in %0d, read sampled in %s, write in %s, settle %0d instants",
             index, phase, first, apply, offset_text(READ_OFFSET[kind]),
             offset_text(WRITE_OFFSET[kind]), settle_cycles / INSTANT);

    // the lane goes on from its relock
    if (gap_end >= 0) tag_base = gap_end;
    gap_first = -1;
    gap_end   = -1;
  endtask

  task automatic run();
    int index = 0;
    seed = test_seed();
    u_bench.setup(seed, CYCLE_LIMIT);
    commit_address = kgl_seq_global_address("commit");
    status_address = kgl_seq_global_address("status");
    blk_status_address = kgl_seq_counter_address(BLOCK, "status");
    for (int c = 0; c < CHANNELS; c++) begin
      pedestal[c] = kgl_wg_pedestal(u_bench.quiet_generator, CHANNELS * BLOCK + c);
    end
    u_bench.reset_chip(4);
    u_bench.wait_release();
    fork
      drive_lane();
    join_none

    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.pulse_sync();
    u_bench.link.set_profile(LINK_10G);
    u_bench.run_sequence("run");

    for (int phase = FIRST_PHASE; phase <= LAST_PHASE; phase++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        run_round(index, phase, kind);
        index++;
      end
    end
    $display("%0d reads compared, %0d sampled in the apply cycle, %0d rounds settled with the near write",
             reads_compared, reads_open, writes_taken);

    u_bench.drain_and_check();
    u_bench.check_identity(1'b1);
    u_bench.finish("tb_kgl_top_relock_apply_cycle");
  endtask
end

task automatic kgl_top_relock_apply_cycle_body();
  kgl_top_relock_apply_cycle.run();
endtask
