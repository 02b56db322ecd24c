// Per-block weights of the singles list and of snapshots, and class shares by the quanta, on a paced link
if (1) begin : kgl_top_list_shares
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int RANGE_SET = 0;
  localparam int EXTREME_SET = 1;
  localparam int CLASS_SET = 2;
  localparam int SNAPSHOT_SET = 3;
  localparam int SETTLE_CYCLES = 4000;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int WEIGHT_OFFSET = 'h2C;
  localparam int SNAPSHOT_OFFSET = 'h28;
  localparam int QUANTUM_SINGLES_ADDRESS = 'h58;
  localparam int QUANTUM_SNAPSHOT_ADDRESS = 'h5C;
  localparam int QUANTUM_SINGLES = 64;
  localparam int QUANTUM_SNAPSHOT = 192;
  localparam int SNAPSHOT_PRE = 4;
  localparam int SNAPSHOT_POST = 28;
  localparam int SINGLE_BEATS = 2;
  localparam int ZERO_WEIGHT_BLOCK = 0;
  localparam int CLASS_LINK_BEATS_PER_72 = 6;
  localparam int LINK_BEAT_CREDIT = 72;
  localparam int WARMUP_INSTANTS = 4000;
  localparam int STEP_INSTANTS = 500;
  localparam int INSTANT_LIMIT = 400_000;
  localparam real CLASS_RATE_PER_WEIGHT = 600.0e3;
  localparam real SHARE_TOLERANCE = 0.05;
  localparam real SAMPLE_RATE = 112.5e6;
  localparam longint unsigned CYCLE_LIMIT = 64'd400_000_000;

  // Singles weights 1 to 8 on the even blocks, out of index order, with
  // Poisson pulses at 300 k/s per unit of weight, never closer than 25
  // instants so that each opens its own hit (the hold-off is 24). The link
  // takes 3.6 M singles/s, so every block is offered three times its share.
  localparam int RANGE_BLOCKS = 8;
  localparam int RANGE_CYCLES = 24;
  localparam int RANGE_LINK_PERIOD = 62;
  localparam int RANGE_RESOLUTION = 25;
  localparam real RANGE_RATE_PER_WEIGHT = 300.0e3;

  // Singles weights 17, 255, 0 and 1. Rounds 18 to 255 visit the block of
  // weight 255 alone, so its queue of 8 must refill faster than the link
  // takes singles. Poisson pulses leave gaps of a few hundred instants that
  // empty it, so every block pulses every 27 instants (4.2 M/s) and the
  // link takes one single in 128 cycles (3.5 M/s).
  localparam int EXTREME_BLOCKS = 4;
  localparam int EXTREME_CYCLES = 8;
  localparam int EXTREME_LINK_PERIOD = 64;
  localparam int EXTREME_BLOCK[EXTREME_BLOCKS] = '{1, 6, 10, 13};
  localparam int EXTREME_WEIGHT[EXTREME_BLOCKS] = '{17, 255, 0, 1};

  // Snapshot weights 0, 255, 1 and 17 with 3, 33, 3 and 17-beat packets, so
  // the shares must hold in beats. Pulses every 27 instants give the heavy
  // block 137 M beats/s against a link of 90 M/s, so it stays backlogged
  // while it sends alone at the end of each round.
  localparam int SNAPSHOT_BLOCKS = 4;
  localparam int SNAPSHOT_ROUNDS = 30;
  localparam int SNAPSHOT_LINK_PERIOD = 5;
  localparam int SNAPSHOT_BLOCK[SNAPSHOT_BLOCKS] = '{3, 5, 8, 12};
  localparam int SNAPSHOT_WEIGHT[SNAPSHOT_BLOCKS] = '{0, 255, 1, 17};
  localparam int SNAPSHOT_WORDS_PRE[SNAPSHOT_BLOCKS] = '{1, 4, 0, 4};
  localparam int SNAPSHOT_WORDS_POST[SNAPSHOT_BLOCKS] = '{1, 28, 2, 12};

  localparam int PULSE_SPACING = 27;

  int seed;
  int singles_weight[BLOCKS];
  int snapshot_weight[BLOCKS];
  int snapshot_setting[BLOCKS];
  real rate[BLOCKS];
  int members;
  int link_period;
  bit pacing = 1'b0;

  // Packets of one class on the port: per block the singles or beats, and
  // for every pair of members the range of n_a * w_b - n_b * w_a
  bit watching = 1'b0;
  bit in_packet = 1'b0;
  int watched_type;
  longint goal;
  longint total;
  longint amount[BLOCKS];
  int packets[BLOCKS];
  int share_weight[BLOCKS];
  longint difference[BLOCKS][BLOCKS];
  longint highest[BLOCKS][BLOCKS];
  longint lowest[BLOCKS][BLOCKS];

  function automatic bit member(input int block);
    return block < 32 && ((members >> block) & 1) != 0;
  endfunction

  function automatic void note_packet(input logic [63:0] header);
    int block;
    longint part;
    block = int'(header[51:47]);
    if (int'(header[63:60]) != watched_type || block >= BLOCKS) begin
      return;
    end
    if (!member(block)) begin
      u_bench.error($sformatf("block %0d, which has no traffic of this class, sent a packet",
                              block));
      return;
    end
    part = watched_type == PACKET_SINGLE ? 1 : longint'(header[59:52]);
    amount[block] += part;
    packets[block]++;
    total += part;
    for (int other = 0; other < BLOCKS; other++) begin
      if (other == block || !member(other)) continue;
      difference[block][other] += part * longint'(share_weight[other]);
      difference[other][block] -= part * longint'(share_weight[other]);
      if (difference[block][other] > highest[block][other]) begin
        highest[block][other] = difference[block][other];
      end
      if (difference[other][block] < lowest[other][block]) begin
        lowest[other][block] = difference[other][block];
      end
    end
    if (total >= goal) begin
      watching = 1'b0;
    end
  endfunction

  task automatic start_monitor();
    fork
      forever begin
        @(posedge u_bench.clk);
        if (!u_bench.rst_n) begin
          in_packet = 1'b0;
        end else if (u_bench.m_axis_tvalid && u_bench.m_axis_tready) begin
          if (!in_packet && watching) note_packet(u_bench.m_axis_tdata);
          in_packet = !u_bench.m_axis_tlast;
        end
      end
    join_none
  endtask

  // Counts packets of the type until the members have sent the goal, in
  // singles or beats. Returns the instants it took.
  task automatic watch(input int packet_type, input longint wanted, output longint instants);
    for (int a = 0; a < BLOCKS; a++) begin
      amount[a] = 0;
      packets[a] = 0;
      for (int b = 0; b < BLOCKS; b++) begin
        difference[a][b] = 0;
        highest[a][b] = 0;
        lowest[a][b] = 0;
      end
    end
    total = 0;
    goal = wanted;
    watched_type = packet_type;
    watching = 1'b1;
    instants = 0;
    while (watching && instants < longint'(INSTANT_LIMIT)) begin
      u_bench.run_instants(STEP_INSTANTS);
      instants += longint'(STEP_INSTANTS);
    end
    if (watching) begin
      watching = 1'b0;
      u_bench.error($sformatf("%0d of the %0d %s delivered in %0d instants", total, goal,
                              packet_type == PACKET_SINGLE ? "singles" : "beats", instants));
    end
  endtask

  // One beat of credit every period cycles, on a link that adds none itself,
  // because the bench's own throttle counts whole beats in 72 cycles
  task automatic pace_link(input int period);
    u_bench.link.throttled_beats = 0;
    u_bench.link.set_profile(LINK_THROTTLED);
    pacing = 1'b1;
    fork
      while (pacing) begin
        u_bench.wait_cycles(period);
        if (pacing) u_bench.link.credit += LINK_BEAT_CREDIT;
      end
    join_none
  endtask

  function automatic void choose(input int set);
    int block;
    members = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      singles_weight[b] = 1;
      snapshot_weight[b] = 1;
      snapshot_setting[b] = (SNAPSHOT_POST << 8) | SNAPSHOT_PRE;
      rate[b] = 0.0;
    end
    case (set)
      RANGE_SET: begin
        for (int i = 0; i < RANGE_BLOCKS; i++) begin
          singles_weight[2*i] = (3 * i) % RANGE_BLOCKS + 1;
          rate[2*i] = RANGE_RATE_PER_WEIGHT * real'(singles_weight[2*i]);
          members |= 1 << (2 * i);
        end
        link_period = RANGE_LINK_PERIOD;
      end
      EXTREME_SET: begin
        for (int i = 0; i < EXTREME_BLOCKS; i++) begin
          block = EXTREME_BLOCK[i];
          singles_weight[block] = EXTREME_WEIGHT[i];
          rate[block] = 1.0;
          members |= 1 << block;
        end
        link_period = EXTREME_LINK_PERIOD;
      end
      SNAPSHOT_SET: begin
        for (int i = 0; i < SNAPSHOT_BLOCKS; i++) begin
          block = SNAPSHOT_BLOCK[i];
          snapshot_weight[block] = SNAPSHOT_WEIGHT[i];
          snapshot_setting[block] = (SNAPSHOT_WORDS_POST[i] << 8) | SNAPSHOT_WORDS_PRE[i];
          rate[block] = 1.0;
          members |= 1 << block;
        end
        link_period = SNAPSHOT_LINK_PERIOD;
      end
      default: begin
        for (int b = 0; b < BLOCKS; b++) begin
          singles_weight[b] = b == ZERO_WEIGHT_BLOCK ? 0 : b % 2 + 1;
          rate[b] = CLASS_RATE_PER_WEIGHT * real'(b % 2 + 1);
        end
        members = u_bench.all_blocks();
        link_period = 0;
      end
    endcase
  endfunction

  // The extreme and snapshot sets pulse periodically on their members, and
  // the generator then only asks whether a rate is set
  function automatic string traffic(input int set);
    string options;
    options = "rate=0";
    if (set == RANGE_SET) begin
      options = {options, $sformatf(";resolution=%0d", RANGE_RESOLUTION)};
    end else if (set != CLASS_SET) begin
      options = {options, $sformatf(";spacing=%0d", PULSE_SPACING)};
    end
    for (int b = 0; b < BLOCKS; b++) begin
      if (rate[b] > 0.0) options = {options, $sformatf(";rate.%0d=%0.0f", b, rate[b])};
    end
    return options;
  endfunction

  // Coincidences and frame marks off. The singles sets have the singles list
  // alone, the snapshot set snapshots alone on its members, and the class set both.
  task automatic set_up(input int set);
    bit singles;
    bit snapshots;
    singles = set != SNAPSHOT_SET;
    snapshots = set == CLASS_SET || set == SNAPSHOT_SET;
    choose(set);
    u_bench.reset_chip(4);
    u_bench.wait_release();
    void'(kgl_seq_set("prompt", 0));
    void'(kgl_seq_set("delayed", 0));
    void'(kgl_seq_set("frame_period", 0));
    void'(kgl_seq_set("run_singles", int'(singles)));
    void'(kgl_seq_set("run_snapshot", int'(snapshots)));
    void'(kgl_seq_set("snapshot", int'(set == CLASS_SET)));
    if (set == SNAPSHOT_SET) begin
      for (int b = 0; b < BLOCKS; b++) begin
        void'(kgl_seq_set_block(b, "snapshot", int'(member(b))));
      end
    end
    u_bench.run_sequence("coinc");
    for (int b = 0; b < BLOCKS; b++) begin
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * b + WEIGHT_OFFSET, (snapshot_weight[b] << 8) |
                             singles_weight[b], 0);
      u_bench.write_register(BLOCK_BASE + BLOCK_SPAN * b + SNAPSHOT_OFFSET, snapshot_setting[b], 0);
    end
    u_bench.write_register(QUANTUM_SINGLES_ADDRESS, QUANTUM_SINGLES, 0);
    u_bench.write_register(QUANTUM_SNAPSHOT_ADDRESS, QUANTUM_SNAPSHOT, 0);
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    if (link_period > 0) begin
      pace_link(link_period);
    end else begin
      u_bench.link.throttled_beats = CLASS_LINK_BEATS_PER_72;
      u_bench.link.set_profile(LINK_THROTTLED);
    end
    u_bench.run_sequence("run");
  endtask

  // Periodic pulses leave no gap in which the bench can hand a lane back to
  // the quiet source, so they end by themselves once the measurement, paced
  // by the link, must be over: the beats to send at one beat in link_period
  // cycles, and 5% more.
  task automatic start_pulses(input int set, input longint beats);
    string options;
    longint last_pulse;
    options = traffic(set);
    if (set == EXTREME_SET || set == SNAPSHOT_SET) begin
      last_pulse = longint'(WARMUP_INSTANTS) + longint'(STEP_INSTANTS) +
          beats * longint'(link_period) * 21 / 80;
      options = {options, $sformatf(";until=%0d", last_pulse)};
    end
    u_bench.start_traffic("poisson_8m", options, seed);
    u_bench.run_instants(WARMUP_INSTANTS);
  endtask

  // The queues drain at the full rate. Every loss but the drops of the
  // singles list and snapshots must stay 0, and the singles-list drops must
  // reconcile with ACCEPTED.
  task automatic finish_run(input int set);
    pacing = 1'b0;
    u_bench.link.set_profile(LINK_FULL);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    if (set != SNAPSHOT_SET) begin
      u_bench.reconcile_singles(u_bench.all_blocks());
    end
    u_bench.check_identity(1'b0);
    for (int b = 0; b < BLOCKS; b++) begin
      if (u_bench.counter_of(b, "buffer_full_drop") != 0 || u_bench.counter_of(b, "late_drop") != 0)
      begin
        u_bench.error($sformatf("block %0d lost singles to buffer space or lateness", b));
      end
    end
  endtask

  function automatic real check_share(input string what, input longint part, input longint whole,
                                      input real expected);
    real share;
    real ratio;
    share = real'(part) / real'(whole);
    ratio = share / expected;
    $display("%s: share %0.3f%%, expected %0.3f%%, ratio %0.4f", what, share * 100.0,
             expected * 100.0, ratio);
    if (ratio < 1.0 - SHARE_TOLERANCE || ratio > 1.0 + SHARE_TOLERANCE) begin
      u_bench.error($sformatf("%s share off its expected share by more than %0.0f%%", what,
                              SHARE_TOLERANCE * 100.0));
    end
    return ratio;
  endfunction

  // Bounds of the model against the measured ranges, for every pair of members
  function automatic void check_pairs(input string what, input bit snapshot);
    longint bound;
    longint range;
    for (int a = 0; a < BLOCKS; a++) begin
      for (int b = a + 1; b < BLOCKS; b++) begin
        if (!member(a) || !member(b)) continue;
        bound = snapshot ? kgl_dpi_snapshot_pair_bound(u_bench.model, a, b) :
            kgl_dpi_list_pair_bound(u_bench.model, members, a, b);
        range = highest[a][b] - lowest[a][b];
        $display("blocks %2d and %2d, weights %0d and %0d: %s spans %0d, bound %0d", a, b,
                 share_weight[a], share_weight[b], what, range, bound);
        if (range > bound) begin
          u_bench.error($sformatf("blocks %0d and %0d: %s spans %0d, above the bound %0d", a, b,
                                  what, range, bound));
        end
      end
    end
  endfunction

  // Every member backlogged on the singles list alone. The run counts a
  // whole number of cycles of rounds, in which a member receives its weight
  // in singles at any phase, so under the rule every share is exact.
  task automatic list_run(input int set, input int cycles);
    int cycle_length;
    longint instants;
    set_up(set);
    cycle_length = kgl_dpi_list_cycle_length(u_bench.model, members);
    for (int b = 0; b < BLOCKS; b++) begin
      share_weight[b] = 0;
    end
    for (int i = 0; i < cycle_length; i++) begin
      share_weight[kgl_dpi_list_cycle_block(u_bench.model, members, i)]++;
    end
    start_pulses(set, longint'(SINGLE_BEATS * cycles) * longint'(cycle_length));
    watch(PACKET_SINGLE, longint'(cycles) * longint'(cycle_length), instants);
    finish_run(set);

    $display("singles list set %0d: %0d cycles of %0d singles in %0.3f ms, a link beat every %0d cycles",
             set, cycles, cycle_length, real'(instants) / SAMPLE_RATE * 1.0e3, link_period);
    for (int b = 0; b < BLOCKS; b++) begin
      if (!member(b)) continue;
      void'(check_share($sformatf(
            "block %2d, weight %0d (%0d a cycle), %0d singles, %0d accepted, %0d list drops",
            b,
            singles_weight[b],
            share_weight[b],
            amount[b],
            u_bench.counter_of(b, "accepted"),
            u_bench.counter_of(b, "singles_list_drop")
            ), amount[b], total, real'(share_weight[b]) / real'(cycle_length)));
      if (u_bench.counter_of(b, "singles_list_drop") == 0) begin
        u_bench.error($sformatf("block %0d dropped no singles-list entry, so it was not backlogged",
                                b));
      end
    end
    check_pairs("n_a*w_b - n_b*w_a", 1'b0);
  endtask

  // Every member's packet buffer backlogged, snapshots alone on the link.
  // Rounds do not show on the port, so the deficits left at either end of
  // the run blur the shares by up to one packet and one quantum.
  task automatic snapshot_run(input int rounds);
    longint round_total;
    longint instants;
    real ratio;
    real worst;
    set_up(SNAPSHOT_SET);
    round_total = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      share_weight[b] = member(b) ? kgl_dpi_snapshot_round_beats(u_bench.model, b) / 8 : 0;
      round_total += member(b) ? longint'(kgl_dpi_snapshot_round_beats(u_bench.model, b)) : 0;
    end
    start_pulses(SNAPSHOT_SET, longint'(rounds) * round_total);
    watch(PACKET_SNAPSHOT, longint'(rounds) * round_total, instants);
    finish_run(SNAPSHOT_SET);

    $display("snapshot weights: %0d beats, %0d rounds of %0d beats, in %0.3f ms, a link beat every %0d cycles",
             total, rounds, round_total, real'(instants) / SAMPLE_RATE * 1.0e3, link_period);
    worst = 0.0;
    for (int b = 0; b < BLOCKS; b++) begin
      if (!member(b)) continue;
      ratio = check_share($sformatf(
              "block %2d, weight %0d (%0d beats a round), %0d snapshots, %0d beats, %0d drops",
              b,
              snapshot_weight[b],
              8 * share_weight[b],
              packets[b],
              amount[b],
              u_bench.counter_of(b, "snapshot_drop")
              ), amount[b], total, real'(8 * share_weight[b]) / real'(round_total));
      if (ratio - 1.0 > worst) worst = ratio - 1.0;
      if (1.0 - ratio > worst) worst = 1.0 - ratio;
      if (u_bench.counter_of(b, "snapshot_drop") == 0) begin
        u_bench.error($sformatf("block %0d dropped no snapshot, so it was not backlogged", b));
      end
    end
    $display("snapshot weights: largest deviation %0.2f%% (required at most %0.0f%%)",
             worst * 100.0, SHARE_TOLERANCE * 100.0);
    check_pairs("s_a*w_b - s_b*w_a", 1'b1);
  endtask

  // Singles list and snapshots both backlogged: beats by the class quanta
  task automatic class_run(input int required_beats);
    longint instants;
    longint reached;
    longint singles_beats;
    longint snapshot_beats;
    set_up(CLASS_SET);
    start_pulses(CLASS_SET, 0);
    u_log.start(0);
    instants = 0;
    do begin
      u_bench.run_instants(STEP_INSTANTS);
      instants += longint'(STEP_INSTANTS);
      reached = 0;
      for (int b = 0; b < BLOCKS; b++) begin
        reached += u_log.snapshot_beats[b] + longint'(SINGLE_BEATS * u_log.single_count(0, b));
      end
    end while (reached < longint'(required_beats) && instants < longint'(INSTANT_LIMIT));
    u_log.stop();
    if (reached < longint'(required_beats)) begin
      u_bench.error($sformatf("%0d of the %0d beats delivered in %0d instants", reached,
                              required_beats, instants));
    end
    finish_run(CLASS_SET);

    singles_beats = 0;
    snapshot_beats = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      singles_beats += longint'(SINGLE_BEATS * u_log.single_count(0, b));
      snapshot_beats += u_log.snapshot_beats[b];
    end
    $display("classes: %0d singles-list and %0d snapshot beats in %0.3f ms", singles_beats,
             snapshot_beats, real'(instants) / SAMPLE_RATE * 1.0e3);
    void'(check_share($sformatf("singles list at quantum %0d", QUANTUM_SINGLES), singles_beats,
                      singles_beats + snapshot_beats, real'(QUANTUM_SINGLES) /
                      real'(QUANTUM_SINGLES + QUANTUM_SNAPSHOT)));
    for (int b = 0; b < BLOCKS; b++) begin
      if (u_bench.counter_of(b, "snapshot_drop") == 0 ||
          u_bench.counter_of(b, "singles_list_drop") == 0) begin
        u_bench.error($sformatf("block %0d dropped no snapshot or no singles-list entry", b));
      end
    end
  endtask

  // The sets use blocks up to 14
  task automatic run();
    int count;
    bit snapshot_part;
    string name;
    seed = test_seed();
    snapshot_part = $test$plusargs("snapshot_weights");
    name = snapshot_part ? "tb_kgl_top_snapshot_weights" : "tb_kgl_top_list_shares";
    u_bench.setup(seed, CYCLE_LIMIT);
    start_monitor();
    if (BLOCKS < 2 * RANGE_BLOCKS) begin
      u_bench.error($sformatf("the weight sets need 16 blocks, the build has %0d", BLOCKS));
    end else if (snapshot_part) begin
      snapshot_run($value$plusargs("snapshot_rounds=%d", count) ? count : SNAPSHOT_ROUNDS);
    end else begin
      list_run(RANGE_SET, $value$plusargs("list_cycles=%d", count) ? count : RANGE_CYCLES);
      list_run(EXTREME_SET, $value$plusargs("list_cycles=%d", count) ? count : EXTREME_CYCLES);
      class_run($value$plusargs("class_beats=%d", count) ? count :
                40 * (QUANTUM_SINGLES + QUANTUM_SNAPSHOT));
    end
    u_bench.finish(name);
  endtask
end

task automatic kgl_top_list_shares_body();
  kgl_top_list_shares.run();
endtask
