// Pending bit and shadow write in the cycles around the apply of a drain by instants or by the time base
if (1) begin : kgl_top_relock_apply_cycle
  localparam int BLOCK = 2;
  localparam int CHANNELS = 4;
  localparam int SETTLE_CYCLES = 4000;
  localparam longint INSTANT = 4;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  // Drain kinds and their variants. A drain by instants has its apply in
  // t0(D) + 126. Its lane loses the lock in slot 1 of instant D + 8 and locks
  // again on a tag 0 of cycle t0(D) + 121 + variant, which puts channel 3 of
  // the last drain instant in t0(D) + 124 + variant, and variant -1 keeps the
  // lock. A drain by the time base has its apply in S + 128. For a disabled
  // block the commit enables, the lane's tag 0 comes in A + variant. A lane
  // unlocked at the start locks again on a tag 0 of S + 60 or S + 62, inside
  // the drain, or of A or A + 1.
  localparam int BY_INSTANTS = 0;
  localparam int DISABLED = 1;
  localparam int UNLOCKED = 2;
  localparam int DRAIN_KINDS = 3;
  localparam int FIRST_VARIANT[DRAIN_KINDS] = '{-1, 0, 0};
  localparam int LAST_VARIANT[DRAIN_KINDS] = '{3, 3, 3};
  localparam longint APPLY_AFTER = 126;
  localparam longint LOSS_AFTER = 33;
  localparam longint RELOCK_AFTER = 121;
  localparam longint TIMED_APPLY_AFTER = 128;
  localparam longint UNLOCKED_RELOCK[4] = '{60, 62, 128, 129};

  // Round kinds: the cycle of a read, the first access cycle in which it
  // samples the register, and of a BASELINE write, the cycle in which it
  // completes, both against the apply cycle. A write that completes by
  // A - 1 is applied, a later one waits for the next commit.
  localparam int KINDS = 9;
  localparam int NONE = 99;
  localparam int READ_OFFSET[KINDS] = '{-2, -1, 0, 1, 2, NONE, NONE, 1, 2};
  localparam int WRITE_OFFSET[KINDS] = '{NONE, NONE, -2, -2, -2, 1, 2, -1, 0};
  localparam int LAST_TAKEN = -1;

  // A settle with B = 4 lasts about 300 instants, one with B = 2 about 110
  localparam int BASELINE_COMMIT = 2;
  localparam int BASELINE_NEAR = 4;
  localparam longint LONG_SETTLE_INSTANTS = 200;

  localparam int CTRL_ADDRESS = 'h1000 + 'h100 * BLOCK;
  localparam int BASELINE_ADDRESS = 'h1000 + 'h100 * BLOCK + 'h10;
  localparam int ENABLE_BIT = 0;
  localparam int STATUS_PENDING_BIT = 1;
  localparam int BLK_STATUS_PENDING_BIT = 8;
  localparam int STATE_DISABLED = 0;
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
  int blk_ctrl;
  int reads_posted;
  int reads_compared;
  int writes_taken;
  int tag_errors;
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

  function automatic string drain_text(int drain, int variant);
    case (drain)
      BY_INSTANTS: return $sformatf("drain by instants, relock phase %0d", variant);
      DISABLED: return $sformatf("disabled block, tag 0 in A + %0d", variant);
      default:
      return $sformatf("lane unlocked at the start, relock in S + %0d", UNLOCKED_RELOCK[variant]);
    endcase
  endfunction

  task automatic wait_for(longint at);
    while (next_cycle() < at) @(negedge u_bench.clk);
    if (next_cycle() != at) u_bench.error($sformatf("cycle %0d passed unseen", at));
  endtask

  // Reads go to COMMIT, STATUS and BLK_STATUS in turn
  function automatic int read_address(int read);
    case (read % 3)
      0: return commit_address;
      1: return status_address;
      default: return blk_status_address;
    endcase
  endfunction

  function automatic int pending_bit(int read);
    case (read % 3)
      0: return BLOCK;
      1: return STATUS_PENDING_BIT;
      default: return BLK_STATUS_PENDING_BIT;
    endcase
  endfunction

  // Model and chip back to a quiet block in the given state, then its
  // counters and registers
  task automatic finish_round(int round, int state);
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
      if (kgl_dpi_state(u_bench.model, BLOCK) == state && pending == 0 && dead == last_dead) begin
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
    end while ((pending != 0 || status[2:0] != state[2:0]) && polls < POLL_LIMIT);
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

  // A commit that clears the enable, drained by instants from a locked idle block
  task automatic disable_block(int round);
    u_bench.write_register(CTRL_ADDRESS, blk_ctrl & ~(1 << ENABLE_BIT), 0);
    u_bench.write_register(commit_address, 1 << BLOCK, 0);
    finish_round(round, STATE_DISABLED);
  endtask

  task automatic run_round(int index, int drain, int variant, int kind);
    int ticket;
    int read_ticket = -1;
    int write_ticket = -1;
    int read = -1;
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
    longint drain_start;
    longint read_post = -1;
    longint write_post = -1;
    longint settle_cycles = 0;
    bit taken;

    if (drain == DISABLED) disable_block(index);

    // A lane unlocked at the start loses its lock before the commit is written
    if (drain == UNLOCKED) begin
      gap_first = next_cycle() + 1;
      gap_end   = NEVER;
    end
    u_bench.write_register(BASELINE_ADDRESS, BASELINE_COMMIT, 0);
    if (drain == DISABLED) u_bench.write_register(CTRL_ADDRESS, blk_ctrl, 0);
    ticket = u_bench.apb_post(ACCESS_WRITE, commit_address, 1 << BLOCK, STROBE_ALL);
    u_bench.apb_wait(ticket, rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_WRITE, commit_address, 1 << BLOCK, 0, 0, rtl_error, rtl_data,
                         model_error, model_data);
    written = longint'(u_bench.apb_cycle(ticket));

    // The start step S is the first step after the write. A locked lane
    // drains from instant D, the first whose channel 3 comes in S + 3 or
    // later, and any other from S.
    step = written + 1;
    while ((phase_at[written] + int'(step - written)) % 4 != 0) step++;
    if (drain == BY_INSTANTS) begin
      decide = step + 3;
      while (tag_at(decide) != CHANNELS - 1) decide++;
      first = decide - longint'(CHANNELS) + 1;
      apply = first + APPLY_AFTER;
      drain_start = decide;
      if (variant >= 0) begin
        gap_first = first + LOSS_AFTER;
        gap_end   = first + RELOCK_AFTER + longint'(variant);
      end
    end else begin
      apply = step + TIMED_APPLY_AFTER;
      drain_start = step;
      if (drain == DISABLED) tag_base = apply + longint'(variant);
      else gap_end = step + UNLOCKED_RELOCK[variant];
    end
    if (READ_OFFSET[kind] != NONE) read_post = apply + longint'(READ_OFFSET[kind]) - 2;
    if (WRITE_OFFSET[kind] != NONE) write_post = apply + longint'(WRITE_OFFSET[kind]) - 4;

    // The model enters the drain with channel 3 of D, or at the start step
    wait_for(drain_start);
    if (kgl_dpi_state(u_bench.model, BLOCK) == STATE_DRAIN) begin
      u_bench.error($sformatf("round %0d: the model drains before cycle %0d", index, drain_start));
    end
    wait_for(drain_start + 1);
    if (kgl_dpi_state(u_bench.model, BLOCK) != STATE_DRAIN) begin
      u_bench.error($sformatf("round %0d: the model does not drain from cycle %0d", index,
                              drain_start));
    end

    // A read samples in its first access cycle, two cycles before it completes
    while (next_cycle() <= apply + 2 || next_cycle() <= read_post || next_cycle() <= write_post) begin
      if (next_cycle() == write_post) begin
        write_ticket = u_bench.apb_post(ACCESS_WRITE, BASELINE_ADDRESS, BASELINE_NEAR, STROBE_ALL);
      end
      if (next_cycle() == read_post) begin
        read = reads_posted++;
        read_ticket = u_bench.apb_post(ACCESS_READ, read_address(read), 0, 0);
      end
      @(negedge u_bench.clk);
    end

    // The model's pending bit from the specification
    if (!pending_at[apply-2] || !pending_at[apply-1] || !pending_at[apply] || pending_at[apply+1] ||
        pending_at[apply+2]) begin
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
        u_bench.error($sformatf("round %0d: read of %04h with pslverr", index, read_address(read)));
      end else begin
        reads_compared++;
        if (rtl_data[pending_bit(read)] != expected[0]) begin
          u_bench.error($sformatf(
                        "round %0d, %s: read of %04h sampled in %s shows pending %0b, expected %0b",
                        index,
                        drain_text(
                            drain, variant
                        ),
                        read_address(
                            read
                        ),
                        offset_text(
                            READ_OFFSET[kind]
                        ),
                        rtl_data[pending_bit(read)],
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
    finish_round(index, STATE_IDLE);
    tag_errors += int'((drain == BY_INSTANTS && variant >= 0) || drain == UNLOCKED);
    if (kgl_dpi_counter(u_bench.model, BLOCK, TAG_ERRORS_OFFSET) != tag_errors) begin
      u_bench.error($sformatf("round %0d: the model counts %0d tag errors, expected %0d", index,
                              kgl_dpi_counter(u_bench.model, BLOCK, TAG_ERRORS_OFFSET),
                              tag_errors));
    end
    $display("round %0d: %s, start step %0d, apply in %0d, read sampled in %s, write in %s, settle %0d instants",
             index, drain_text(drain, variant), step, apply, offset_text(READ_OFFSET[kind]),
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
    u_bench.read_register(CTRL_ADDRESS, blk_ctrl);

    for (int drain = 0; drain < DRAIN_KINDS; drain++) begin
      for (int variant = FIRST_VARIANT[drain]; variant <= LAST_VARIANT[drain]; variant++) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          run_round(index, drain, variant, kind);
          index++;
        end
      end
    end
    $display("%0d reads compared, %0d rounds settled with the near write", reads_compared,
             writes_taken);

    u_bench.drain_and_check();
    u_bench.check_identity(1'b1);
    u_bench.finish("tb_kgl_top_relock_apply_cycle");
  endtask
end

task automatic kgl_top_relock_apply_cycle_body();
  kgl_top_relock_apply_cycle.run();
endtask
