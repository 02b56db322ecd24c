// Commits at frame boundaries to four lanes whose tag 0 meets each phase of the time base
if (1) begin : kgl_top_commit_frame
  localparam int FIRST_TESTED = 8;
  localparam int TESTED = 4;
  localparam int ROUNDS = 2;
  localparam int RESET_CYCLES = 4;
  localparam int SETTLE_CYCLES = 4000;
  localparam longint INSTANT = 4;
  localparam longint FRAME_PERIOD = 320;
  localparam int MAX_FRAMES = 64;
  localparam longint unsigned CYCLE_LIMIT = 1_000_000;

  // One commit every three frames, aimed at the first boundary of its slot.
  // A write before the boundary step starts there, one in the step cycle or
  // later starts at the next boundary.
  localparam int FIRST_TARGET = 2;
  localparam int FRAMES_PER_COMMIT = 3;
  localparam int COMMITS = 11;
  localparam int WRITE_OFFSET[COMMITS] = '{-401, -5, -4, -3, -2, -1, 0, 1, 2, 3, 4};
  localparam int FAR_OFFSET = -100;

  // Pulses of a tested block against its deciding instant n, in instants.
  // The near pulse makes the block busy at n - 5 or at n, or is lost to the
  // drain. At -27 with a hold-off of 24 the hit ends at n - 3, between the
  // instant the commit reaches the lane and the one that takes it.
  localparam int NEAR_CASES = 8;
  localparam int NO_PULSE = 1000;
  localparam int NEAR_OFFSET[NEAR_CASES] = '{-30, -27, -6, -5, -1, 0, 1, NO_PULSE};
  localparam int BEFORE_OFFSET = -160;
  localparam int AFTER_OFFSET = 320;
  localparam int FINAL_READ_OFFSET = 370;
  localparam int LATE_CHECK_INSTANTS = 100;
  localparam longint DRAIN_READ_CYCLES = 64;
  localparam longint SETTLE_READ_CYCLES = 160;

  // The apply of a drain by instants from D is in cycle t0(D) + 126, and the
  // lane leaves the drain after channel 3 of D + 31, in t0(D) + 127 or later
  localparam longint APPLY_AFTER = 126;

  // A step with an exponential tail, split evenly over the four channels, so
  // its arrival is the instant of the step
  localparam int PULSE_INSTANTS = 40;
  localparam real PULSE_FRACTION = 0.183;
  localparam real PULSE_DECAY = 4.5;

  // A single reaches the buffer within the merge bound of 256 samples after
  // its time, which is at most 15 samples after its arrival, so a block's
  // counters are final this long after its last pulse and state change
  localparam longint QUIET_INSTANTS = 280;

  // Shadow settings, alternated by commit
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int HOLDOFF_OFFSET = 'h0C;
  localparam int BASELINE_OFFSET = 'h10;
  localparam int CHANNEL_OFFSET = 'h30;
  localparam int BLOCK_STATUS_OFFSET = 'h70;
  localparam int HOLDOFF[2] = '{40, 24};
  localparam int BASELINE[2] = '{3, 2};
  localparam int GAIN[2] = '{14746, 16384};
  localparam int FIRST_HEFF = 24;

  localparam int ACCEPTED_OFFSET = 'h80;
  localparam int PILEUP_OFFSET = 'h84;
  localparam int DRAIN_LOSS_OFFSET = 'h88;
  localparam int DEAD_TIME_OFFSET = 'hA4;
  localparam int LOSS_OFFSET = 'hBC;
  localparam int STATE_IDLE = 1;
  localparam int STATE_DRAIN = 3;
  localparam int STATE_SETTLE = 4;
  localparam int PENDING_BIT = 8;
  localparam int MARK_TYPE = 4;
  localparam int MARK_FIELDS = 4;
  localparam int WAIT_LIMIT = 40000;

  // Lane bits by a variable, because every build compiles this test
  int first_tested = FIRST_TESTED;
  int seed;
  int code_max;
  int commit_address;
  int ctrl_address;
  int status_address;
  int frame_number_address;
  int tested_mask;
  int phase[TESTED];
  int heff_old;

  // Time base of the run
  bit monitoring = 1'b0;
  bit running = 1'b0;
  bit run_seen = 1'b0;
  longint k0;
  longint run_cycle;
  int run_phase;
  int boundaries;
  longint last_boundary_cycle;

  // Hand-placed pulses and what the model did with each commit
  longint pulse_start[TESTED][$];
  longint last_pulse;
  longint last_busy;
  int last_state[TESTED];
  bit last_pending[TESTED];
  longint pending_from[TESTED];
  longint pending_cleared[TESTED];
  longint drain_cycle[TESTED];
  longint apply_cycle[TESTED];

  // Frame marks
  int beat;
  int packet_type;
  longint mark[$];
  int marks;
  int marks_compared;
  bit have_mark;
  int last_number;
  longint last_mark[NUM_BLOCKS][MARK_FIELDS];
  bit expect_valid[MAX_FRAMES];
  longint expect_total[MAX_FRAMES][TESTED];
  longint expect_pileup[MAX_FRAMES][TESTED];
  longint expect_dead[MAX_FRAMES][TESTED];

  // The cycle that the next rising edge samples, seen from a falling edge
  function automatic longint next_cycle();
    return longint'(u_bench.cycle) + 1;
  endfunction

  function automatic int block_of(int k);
    return first_tested + k;
  endfunction

  // Cycle of the step that is boundary j of the run
  function automatic longint boundary_cycle(int j);
    return run_cycle + INSTANT * (longint'(j) + 1) * FRAME_PERIOD - longint'(run_phase);
  endfunction

  // First time base step after the given cycle
  function automatic longint first_step_after(longint cycle);
    longint behind;
    behind = (cycle - run_cycle + longint'(run_phase)) % INSTANT;
    if (behind < 0) behind += INSTANT;
    return cycle - behind + INSTANT;
  endfunction

  function automatic bit quiet(longint now);
    return now - last_busy >= INSTANT * QUIET_INSTANTS &&
        now - last_pulse >= INSTANT * QUIET_INSTANTS;
  endfunction

  function automatic longint counter(int block, int offset);
    return longint'(unsigned'(kgl_dpi_counter(u_bench.model, block, offset)));
  endfunction

  // Frame mark fields: ACCEPTED, PILEUP, LOSS, DEAD_TIME
  function automatic longint mark_field(int block, int field);
    longint word;
    word = mark[2+2*block+field/2];
    return field % 2 == 0 ? longint'(word[31:0]) : longint'(word[63:32]);
  endfunction

  function automatic void take_mark();
    int number;
    longint expected_time;
    longint value;

    number = int'(mark[0][31:0]);
    expected_time = ((k0 + (longint'(number) + 1) * FRAME_PERIOD) & ((longint'(1) << 48) - 1)) << 6;
    if (mark[1] != expected_time) begin
      u_bench.error($sformatf("frame mark %0d: time %0h, the specification gives %0h", number,
                              mark[1], expected_time));
    end
    if (have_mark && number <= last_number) begin
      u_bench.error($sformatf("frame mark %0d after %0d", number, last_number));
    end
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      for (int field = 0; field < MARK_FIELDS; field++) begin
        value = mark_field(b, field);
        if (have_mark && value < last_mark[b][field]) begin
          u_bench.error($sformatf("frame mark %0d: block %0d field %0d fell from %0d to %0d",
                                  number, b, field, last_mark[b][field], value));
        end
        last_mark[b][field] = value;
      end
    end

    // Quiet tested blocks, by the sum that does not depend on the buffer split
    if (number >= 0 && number < MAX_FRAMES && expect_valid[number]) begin
      for (int k = 0; k < TESTED; k++) begin
        value = mark_field(block_of(k), 0) + mark_field(block_of(k), 2);
        if (value != expect_total[number][k] ||
            mark_field(block_of(k), 1) != expect_pileup[number][k] ||
            mark_field(block_of(k), 3) != expect_dead[number][k]) begin
          u_bench.error($sformatf(
                        "frame mark %0d: block %0d accepted plus loss %0d, pile-up %0d, dead time %0d, the model has %0d, %0d, %0d",
                        number, block_of(k), value, mark_field(block_of(k), 1),
                        mark_field(block_of(k), 3), expect_total[number][k],
                        expect_pileup[number][k], expect_dead[number][k]));
        end
      end
      marks_compared++;
    end
    have_mark = 1'b1;
    last_number = number;
    marks++;
  endfunction

  // Output beats, seen at the falling edge before the rising edge that takes them
  function automatic void watch_stream();
    if (!(u_bench.m_axis_tvalid && u_bench.m_axis_tready)) return;
    if (beat == 0) begin
      packet_type = int'(u_bench.m_axis_tdata[63:60]);
      mark.delete();
    end
    if (packet_type == MARK_TYPE) mark.push_back(longint'(u_bench.m_axis_tdata));
    beat++;
    if (u_bench.m_axis_tlast) begin
      if (packet_type == MARK_TYPE && mark.size() == 2 + 2 * NUM_BLOCKS) take_mark();
      beat = 0;
    end
  endfunction

  // Run start, frame numbers and boundary steps of the model against the
  // specification, and the tested blocks' counters at quiet boundaries
  function automatic void watch_frames(longint now);
    int ctrl;
    int number;
    longint steps;
    longint expected;
    int j;

    void'(kgl_dpi_apb_read(u_bench.model, ctrl_address, ctrl));
    if (!running && ctrl[0] && !run_seen) begin
      running = 1'b1;
      run_seen = 1'b1;
      k0 = kgl_dpi_count(u_bench.model);
      run_cycle = now;
      run_phase = kgl_dpi_phase(u_bench.model);
    end
    if (!ctrl[0]) running = 1'b0;
    if (!running) return;

    steps = kgl_dpi_count(u_bench.model) - k0;
    expected = steps >= FRAME_PERIOD ? steps / FRAME_PERIOD - 1 : 0;
    void'(kgl_dpi_apb_read(u_bench.model, frame_number_address, number));
    if (longint'(number) != expected) begin
      u_bench.error($sformatf("model FRAME_NUMBER %0d in cycle %0d, %0d steps into the run",
                              number, now, steps));
    end
    if (kgl_dpi_phase(u_bench.model) != 0 || steps < FRAME_PERIOD ||
        steps % FRAME_PERIOD != 0) begin
      return;
    end
    j = int'(steps / FRAME_PERIOD - 1);
    if (now != boundary_cycle(j)) begin
      u_bench.error($sformatf("boundary %0d in cycle %0d, expected in cycle %0d", j, now,
                              boundary_cycle(j)));
    end
    boundaries = j + 1;
    last_boundary_cycle = now;
    if (j < MAX_FRAMES && quiet(now)) begin
      expect_valid[j] = 1'b1;
      for (int k = 0; k < TESTED; k++) begin
        expect_total[j][k] = counter(block_of(k), ACCEPTED_OFFSET) +
            counter(block_of(k), LOSS_OFFSET);
        expect_pileup[j][k] = counter(block_of(k), PILEUP_OFFSET);
        expect_dead[j][k] = counter(block_of(k), DEAD_TIME_OFFSET);
      end
    end
  endfunction

  // Pending bit and state changes of the tested blocks in the model. A change
  // seen now was made in the cycle before.
  function automatic void watch_blocks(longint now);
    int pending;
    int state;

    void'(kgl_dpi_apb_read(u_bench.model, commit_address, pending));
    for (int k = 0; k < TESTED; k++) begin
      if (pending[block_of(k)] && !last_pending[k] && pending_from[k] < 0) pending_from[k] = now;
      if (!pending[block_of(k)] && last_pending[k] && pending_cleared[k] < 0) begin
        pending_cleared[k] = now - 1;
      end
      last_pending[k] = pending[block_of(k)];
      state = kgl_dpi_state(u_bench.model, block_of(k));
      if (state == STATE_DRAIN && last_state[k] != STATE_DRAIN && drain_cycle[k] < 0) begin
        drain_cycle[k] = now - 1;
      end
      if (state != STATE_DRAIN && last_state[k] == STATE_DRAIN && apply_cycle[k] < 0) begin
        apply_cycle[k] = now - 1;
      end
      if (state != STATE_IDLE) last_busy = now;
      last_state[k] = state;
    end
  endfunction

  // Adds the pulses under way to the lane samples of the next cycle
  function automatic void drive_pulses(longint now);
    int sample;
    real level;
    for (int k = 0; k < TESTED; k++) begin
      level = 0.0;
      while (pulse_start[k].size() > 0 && now >= pulse_start[k][0] + INSTANT * PULSE_INSTANTS) begin
        void'(pulse_start[k].pop_front());
      end
      for (int i = 0; i < pulse_start[k].size(); i++) begin
        if (now == pulse_start[k][i]) begin
          u_bench.injected[block_of(k)]++;
          last_pulse = now;
        end
        if (now >= pulse_start[k][i]) begin
          level += PULSE_FRACTION * real'(1 << SAMPLE_WIDTH) / 4.0 *
              $exp(-real'((now - pulse_start[k][i]) / INSTANT) / PULSE_DECAY);
        end
      end
      if (level > 0.0) begin
        sample = int'(u_bench.lane_sample[block_of(k)*SAMPLE_WIDTH+:SAMPLE_WIDTH]) + int'(level);
        if (sample > code_max) sample = code_max;
        u_bench.lane_sample[block_of(k)*SAMPLE_WIDTH+:SAMPLE_WIDTH] = SAMPLE_WIDTH'(sample);
      end
    end
  endfunction

  task automatic monitor();
    longint now;
    while (monitoring) begin
      @(negedge u_bench.clk);
      now = next_cycle();
      watch_stream();
      watch_frames(now);
      watch_blocks(now);
      drive_pulses(now);
    end
  endtask

  // Pulse start cycle, on a tag-0 cycle of the lane
  function automatic void add_pulse(int k, longint start);
    if (start <= next_cycle()) begin
      u_bench.error($sformatf("block %0d: pulse placed in cycle %0d, already past", block_of(k),
                              start));
      return;
    end
    pulse_start[k].push_back(start);
  endfunction

  // Phase of the time base in the cycles that receive each tested lane's tag 0
  task automatic measure_phases();
    bit found[TESTED];
    int left;
    bit seen[4];
    left = TESTED;
    for (int k = 0; k < TESTED; k++) found[k] = 1'b0;
    while (left > 0) begin
      @(negedge u_bench.clk);
      for (int k = 0; k < TESTED; k++) begin
        if (!found[k] && u_bench.lane_valid[block_of(k)] &&
            u_bench.lane_tag[2*block_of(k)+:2] == 2'd0) begin
          phase[k] = kgl_dpi_phase(u_bench.model);
          found[k] = 1'b1;
          left--;
        end
      end
    end
    for (int p = 0; p < 4; p++) seen[p] = 1'b0;
    for (int k = 0; k < TESTED; k++) seen[phase[k]] = 1'b1;
    for (int p = 0; p < 4; p++) begin
      if (!seen[p]) u_bench.error($sformatf("no tested lane has its tag 0 in phase %0d", p));
    end
  endtask

  task automatic write_shadows(int commit);
    int word;
    for (int k = 0; k < TESTED; k++) begin
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * block_of(k) + HOLDOFF_OFFSET,
                             HOLDOFF[commit%2], 0);
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * block_of(k) + BASELINE_OFFSET,
                             BASELINE[commit%2], 0);
      for (int c = 0; c < 4; c++) begin
        void'(kgl_dpi_apb_read(u_bench.model,
                               BLOCK_BASE + BLOCK_SPAN * block_of(k) + CHANNEL_OFFSET + 4 * c,
                               word));
        word[31:16] = 16'(GAIN[commit%2]);
        u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * block_of(k) + CHANNEL_OFFSET + 4 * c, word,
                               0);
      end
    end
  endtask

  // Drain start against the deciding instant n: an idle block drains from n,
  // and a block busy at n from the end of its hit
  function automatic int drain_offset(int near);
    if (near == NO_PULSE || near >= 0) return 0;
    return near + heff_old >= 1 ? near + heff_old : 0;
  endfunction

  // Always returns at a falling edge, where an access posted starts at the next rising edge
  task automatic wait_for(longint cycle);
    do @(negedge u_bench.clk); while (next_cycle() < cycle);
  endtask

  task automatic read_block_status(int k, int state, bit pending, string when);
    int value;
    u_bench.read_register(BLOCK_BASE + BLOCK_SPAN * block_of(k) + BLOCK_STATUS_OFFSET, value);
    if (value[2:0] != state[2:0] || value[PENDING_BIT] != pending) begin
      u_bench.error($sformatf("block %0d %s: BLK_STATUS %03h, expected state %0d and pending %0b",
                              block_of(k), when, value, state, pending));
    end
  endtask

  // One commit to the four tested blocks, written at offset cycles from the
  // boundary step of its slot
  task automatic one_commit(int number, int commit);
    int offset;
    int target;
    int start_index;
    longint target_cycle;
    longint start;
    longint write;
    longint n_tag0[TESTED];
    int near[TESTED];
    int drain[TESTED];
    int losses[TESTED];
    int pileups[TESTED];
    int expected_losses;
    int ticket[3];
    int rtl_error;
    int rtl_data;
    int model_error;
    int model_data;
    longint read_at[2*TESTED+1];
    int read_kind[2*TESTED+1];
    int reads;
    int cycles;
    int value;
    bit idle;

    offset = WRITE_OFFSET[commit];
    target = FIRST_TARGET + FRAMES_PER_COMMIT * commit;
    start_index = offset < 0 ? target : target + 1;
    target_cycle = boundary_cycle(target);
    start = boundary_cycle(start_index);
    write = target_cycle + longint'(offset);
    heff_old = commit == 0 ? FIRST_HEFF : HOLDOFF[(commit-1)%2];

    write_shadows(commit);

    // Pulses: one under the old settings, a probe on the instant a start
    // at the wrong step would decide on, the near pulse, and one under the
    // new settings
    for (int k = 0; k < TESTED; k++) begin
      n_tag0[k] = start + longint'(phase[k]);
      near[k] = NEAR_OFFSET[(commit+k)%NEAR_CASES];
      drain[k] = drain_offset(near[k]);
      pending_from[k] = -1;
      pending_cleared[k] = -1;
      drain_cycle[k] = -1;
      apply_cycle[k] = -1;
      losses[k] = kgl_dpi_counter(u_bench.model, block_of(k), DRAIN_LOSS_OFFSET);
      pileups[k] = kgl_dpi_counter(u_bench.model, block_of(k), PILEUP_OFFSET);
      add_pulse(k, n_tag0[k] + INSTANT * BEFORE_OFFSET);
      if (offset <= FAR_OFFSET) add_pulse(k, first_step_after(write) + longint'(phase[k]));
      if (offset >= 0) add_pulse(k, target_cycle + longint'(phase[k]));
      if (near[k] != NO_PULSE) add_pulse(k, n_tag0[k] + INSTANT * near[k]);
      add_pulse(k, n_tag0[k] + INSTANT * AFTER_OFFSET);
      pulse_start[k].sort();
    end

    // The write, then FRAME_NUMBER and COMMIT back to back
    wait_for(write - 4);
    if (next_cycle() != write - 4 || u_bench.apb_queue.size() != 0 || u_bench.apb_psel) begin
      u_bench.error($sformatf("commit %0d: the write cannot start in time for cycle %0d", commit,
                              write));
    end
    ticket[0] = u_bench.apb_post(ACCESS_WRITE, commit_address, tested_mask, STROBE_ALL);
    ticket[1] = u_bench.apb_post(ACCESS_READ, frame_number_address, 0, 0);
    ticket[2] = u_bench.apb_post(ACCESS_READ, commit_address, 0, 0);
    while (u_bench.apb_completed <= ticket[0]) @(negedge u_bench.clk);
    if (longint'(u_bench.cycle) != write) begin
      u_bench.error($sformatf("commit %0d: the write completed in cycle %0d, not %0d", commit,
                              u_bench.cycle, write));
    end
    u_bench.apb_wait(ticket[0], rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_WRITE, commit_address, tested_mask, 0, 0, rtl_error, rtl_data,
                         model_error, model_data);
    u_bench.apb_wait(ticket[1], rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_READ, frame_number_address, 0, EXPECT_MODEL, 0, rtl_error, rtl_data,
                         model_error, model_data);
    value = write + 4 >= target_cycle ? target : target - 1;
    if (rtl_data != value) begin
      u_bench.error($sformatf("commit %0d: FRAME_NUMBER %0d in cycle %0d, expected %0d", commit,
                              rtl_data, write + 4, value));
    end
    u_bench.apb_wait(ticket[2], rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_READ, commit_address, 0, EXPECT_MODEL, 0, rtl_error, rtl_data,
                         model_error, model_data);
    if ((rtl_data & tested_mask) != tested_mask) begin
      u_bench.error($sformatf("commit %0d: COMMIT %08h after the write", commit, rtl_data));
    end

    // STATUS.IDLE is not predicted to the cycle, so only the pending bit is compared
    u_bench.check_status_reads = 1'b0;
    u_bench.apb_access(ACCESS_READ, status_address, 0, 0, rtl_error, rtl_data, model_error,
                       model_data);
    u_bench.check_status_reads = 1'b1;
    if (rtl_error != 0 || rtl_data[1] != 1'b1 || model_data[1] != 1'b1) begin
      u_bench.error($sformatf("commit %0d: STATUS %08h, the model has %08h", commit, rtl_data,
                              model_data));
    end

    // Status reads while waiting a frame, in mid-drain and in settle
    reads = 0;
    if (offset >= 0) begin
      read_at[reads] = target_cycle + INSTANT * LATE_CHECK_INSTANTS;
      read_kind[reads] = -1;
      reads++;
    end
    for (int k = 0; k < TESTED; k++) begin
      read_at[reads] = n_tag0[k] + 3 + INSTANT * drain[k] + DRAIN_READ_CYCLES;
      read_kind[reads] = k;
      reads++;
      read_at[reads] = n_tag0[k] + 3 + INSTANT * drain[k] + SETTLE_READ_CYCLES;
      read_kind[reads] = TESTED + k;
      reads++;
    end
    for (int i = 0; i < reads; i++) begin
      for (int j = i + 1; j < reads; j++) begin
        if (read_at[j] < read_at[i]) begin
          longint at = read_at[i];
          int kind = read_kind[i];
          read_at[i] = read_at[j];
          read_kind[i] = read_kind[j];
          read_at[j] = at;
          read_kind[j] = kind;
        end
      end
    end
    for (int i = 0; i < reads; i++) begin
      wait_for(read_at[i]);
      if (read_kind[i] < 0) begin
        for (int k = 0; k < TESTED; k++) begin
          read_block_status(k, STATE_IDLE, 1'b1, "a frame before its start");
        end
      end else if (read_kind[i] < TESTED) begin
        read_block_status(read_kind[i], STATE_DRAIN, 1'b1, "in mid-drain");
      end else begin
        read_block_status(read_kind[i] - TESTED, STATE_SETTLE, 1'b0, "in settle");
      end
    end

    // Counters once the model and the chip are idle again
    cycles = 0;
    do begin
      @(negedge u_bench.clk);
      idle = 1'b1;
      for (int k = 0; k < TESTED; k++) begin
        idle &= kgl_dpi_state(u_bench.model, block_of(k)) == STATE_IDLE && !last_pending[k];
      end
      cycles++;
    end while (!idle && cycles < WAIT_LIMIT);
    if (!idle) u_bench.error($sformatf("commit %0d: tested blocks not idle in the model", commit));
    for (int k = 0; k < TESTED; k++) wait_for(n_tag0[k] + INSTANT * FINAL_READ_OFFSET);
    u_bench.read_register(commit_address, value);
    for (int k = 0; k < TESTED; k++) begin
      u_bench.read_register(BLOCK_BASE + BLOCK_SPAN * block_of(k) + BLOCK_STATUS_OFFSET, value);
      u_bench.read_register(kgl_seq_counter_address(block_of(k), "drain_loss"), value);
      u_bench.read_register(kgl_seq_counter_address(block_of(k), "pileup"), value);
      u_bench.read_register(kgl_seq_counter_address(block_of(k), "dead_time"), value);
    end

    // The model's start, drain, apply and pending bits against the specification
    for (int k = 0; k < TESTED; k++) begin
      longint drain_due;
      drain_due = n_tag0[k] + 3 + INSTANT * drain[k];
      expected_losses = near[k] == 0 || near[k] == 1 ? 1 : 0;
      if (pending_from[k] != write + 1) begin
        u_bench.error($sformatf("commit %0d: block %0d pending from cycle %0d, write in cycle %0d",
                                commit, block_of(k), pending_from[k], write));
      end
      if (drain_cycle[k] != drain_due) begin
        u_bench.error($sformatf(
                      "commit %0d: block %0d drains from the instant whose channel 3 comes in cycle %0d, expected %0d (start step %0d, tag 0 in phase %0d, near pulse %0d)",
                      commit, block_of(k), drain_cycle[k], drain_due, start, phase[k], near[k]));
      end
      if (apply_cycle[k] < drain_due + INSTANT * 31 ||
          apply_cycle[k] >= drain_due + INSTANT * 32) begin
        u_bench.error($sformatf("commit %0d: block %0d applies in cycle %0d, drain from cycle %0d",
                                commit, block_of(k), apply_cycle[k], drain_due));
      end
      if (pending_cleared[k] != drain_due - 3 + APPLY_AFTER) begin
        u_bench.error($sformatf("commit %0d: block %0d pending until cycle %0d, apply in cycle %0d",
                                commit, block_of(k), pending_cleared[k],
                                drain_due - 3 + APPLY_AFTER));
      end
      if (kgl_dpi_counter(u_bench.model, block_of(k), DRAIN_LOSS_OFFSET) - losses[k] !=
          expected_losses ||
          kgl_dpi_counter(u_bench.model, block_of(k), PILEUP_OFFSET) != pileups[k]) begin
        u_bench.error($sformatf(
                      "commit %0d: block %0d with near pulse %0d: the model counts %0d drain losses and %0d pile-ups, the specification %0d and 0",
                      commit, block_of(k), near[k],
                      kgl_dpi_counter(u_bench.model, block_of(k), DRAIN_LOSS_OFFSET) - losses[k],
                      kgl_dpi_counter(u_bench.model, block_of(k), PILEUP_OFFSET) - pileups[k],
                      expected_losses));
      end
    end
    $display("round %0d commit %0d: write %0d cycles from boundary %0d, start at boundary %0d, drains from n + %0d %0d %0d %0d",
             number, commit, offset, target, start_index, drain[0], drain[1], drain[2], drain[3]);
  endtask

  task automatic round(int number, bit synced);
    longint stopped;
    int frame_number;

    u_bench.reset_chip(RESET_CYCLES);
    u_bench.wait_release();
    void'(kgl_seq_set("frame_period", int'(FRAME_PERIOD)));
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    if (synced) u_bench.pulse_sync();
    measure_phases();

    // Monitors from before the run bit is set
    running = 1'b0;
    run_seen = 1'b0;
    boundaries = 0;
    last_boundary_cycle = 0;
    last_pulse = -INSTANT * QUIET_INSTANTS;
    last_busy = next_cycle();
    beat = 0;
    marks = 0;
    marks_compared = 0;
    have_mark = 1'b0;
    for (int j = 0; j < MAX_FRAMES; j++) expect_valid[j] = 1'b0;
    for (int k = 0; k < TESTED; k++) begin
      pulse_start[k].delete();
      last_state[k] = kgl_dpi_state(u_bench.model, block_of(k));
      last_pending[k] = 1'b0;
    end
    monitoring = 1'b1;
    fork
      monitor();
    join_none

    u_bench.link.set_profile(LINK_FULL);
    u_bench.run_sequence("run");
    u_bench.start_traffic("poisson_8m", $sformatf(
                          "rate=150e3;rate.%0d=0;rate.%0d=0;rate.%0d=0;rate.%0d=0", block_of(0),
                          block_of(1), block_of(2), block_of(3)), seed + number);
    if (!run_seen) u_bench.error("the model never saw the run bit set");

    for (int commit = 0; commit < COMMITS; commit++) begin
      one_commit(number, commit);
    end

    // A boundary with the whole chip quiet, whose mark must hold the final counts
    u_bench.stop_traffic();
    stopped = next_cycle();
    while (last_boundary_cycle < stopped + INSTANT * QUIET_INSTANTS) @(negedge u_bench.clk);
    u_bench.run_instants(16);
    u_bench.read_register(frame_number_address, frame_number);
    u_bench.drain_and_check();
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.check_identity(1'b0);
    monitoring = 1'b0;
    u_bench.wait_cycles(2);

    if (!have_mark || last_number != boundaries - 1 || frame_number != boundaries - 1) begin
      u_bench.error($sformatf(
                    "round %0d: %0d boundaries, FRAME_NUMBER %0d, last frame mark %0d of %0d",
                    number, boundaries, frame_number, last_number, marks));
    end else begin
      string names[MARK_FIELDS] = '{"accepted", "pileup", "loss", "dead_time"};
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        for (int field = 0; field < MARK_FIELDS; field++) begin
          if (last_mark[b][field] != longint'(unsigned'(u_bench.counter_of(b, names[field])))) begin
            u_bench.error($sformatf("last frame mark: block %0d %s %0d, the register reads %0d", b,
                                    names[field], last_mark[b][field],
                                    u_bench.counter_of(b, names[field])));
          end
        end
      end
    end
    if (marks_compared == 0) begin
      u_bench.error($sformatf("round %0d: no frame mark at a quiet boundary of the tested blocks",
                              number));
    end
    $display("round %0d: tag 0 in phases %0d %0d %0d %0d %s, %0d frame marks, %0d compared with the model",
             number, phase[0], phase[1], phase[2], phase[3],
             synced ? string'("after a sync") : string'("without a sync"),
             marks, marks_compared);
  endtask

  // One round from reset and one after a sync, with lanes skewed by 0 to 3
  // cycles, so the tested tags meet every phase in both
  task automatic run();
    if (NUM_BLOCKS < FIRST_TESTED + TESTED) begin
      $display("FAIL tb_kgl_top_commit_frame needs %0d blocks", FIRST_TESTED + TESTED);
      $fatal(1);
    end
    seed = test_seed();
    for (int k = 0; k < TESTED; k++) u_bench.skew[block_of(k)] = k;
    u_bench.setup(seed, CYCLE_LIMIT);
    code_max = (1 << SAMPLE_WIDTH) - 1;
    commit_address = kgl_seq_global_address("commit");
    ctrl_address = kgl_seq_global_address("ctrl");
    status_address = kgl_seq_global_address("status");
    frame_number_address = kgl_seq_global_address("frame_number");
    tested_mask = ((1 << TESTED) - 1) << FIRST_TESTED;
    for (int number = 0; number < ROUNDS; number++) begin
      round(number, number == 1);
    end
    u_bench.finish("tb_kgl_top_commit_frame");
  endtask
end

task automatic kgl_top_commit_frame_body();
  kgl_top_commit_frame.run();
endtask
