// Two singles of one block less than 2 x WINDOW apart, and the window overflow they cause
task automatic kgl_top_window_overflow_body();
  localparam int SETTLE_CYCLES = 4000;
  localparam int WINDOW = 255;
  localparam int CFT_DELAY = 8;
  localparam int CFT_FRACTION = 128;
  localparam int M1 = 6;
  localparam int TRAP_LENGTH = 8;
  localparam int GAP = 4;
  localparam int ARRIVAL_THRESHOLD = 6400;
  localparam int EVENTS = 4;
  localparam int EVENT_SPACING = 600;
  localparam int FIRST_EVENT = 200;
  localparam int TIMED = 0;
  localparam int EARLY_PARTNER = 1;
  localparam int MULTIPLE_PARTNER = 2;
  localparam int LATE_PARTNER = 3;
  localparam int TABLE_WALK = 0;
  localparam int TABLE_POSITION = 1;
  localparam int TABLE_CALIBRATION = 2;
  localparam int WALK_ENTRIES = 32;
  localparam int POSITION_ENTRIES = 4096;
  localparam int CALIBRATION_ENTRIES = 256;
  localparam int LOW_BIN_LIMIT = 3;
  localparam int CENTRE_X = 32;
  localparam int LEFT_CRYSTAL = 1;
  localparam int RIGHT_CRYSTAL = 2;
  localparam int GAIN_ONE = 16384;
  localparam int CRYSTAL_ENABLE = 1 << 24;
  localparam int OFFSET_SHIFT = 16;
  localparam int OFFSET_LATEST = 'h7F;
  localparam int OFFSET_EARLIEST = 'h80;
  localparam longint unsigned CYCLE_LIMIT = 800_000;

  int seed;
  int policy;
  int table_addr;
  int table_data;
  int overflows;
  real start;
  string pulses;

  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();

  // Walk entries and fine offsets at their limits: the large first pulse of
  // an event lands 254/64 sample late, the smaller second one 256/64 early.
  table_addr = kgl_seq_global_address("table_addr");
  table_data = kgl_seq_global_address("table_data");
  u_bench.write_register(table_addr, (TABLE_WALK << 24) | (TIMED << 16), 0);
  for (int bin = 0; bin < WALK_ENTRIES; bin++) begin
    u_bench.write_register(table_data, bin < LOW_BIN_LIMIT ? 'h80 : 'h7F, 0);
  end
  u_bench.write_register(table_addr, (TABLE_POSITION << 24) | (TIMED << 16), 0);
  for (int index = 0; index < POSITION_ENTRIES; index++) begin
    u_bench.write_register(table_data, index % 64 < CENTRE_X ? LEFT_CRYSTAL : RIGHT_CRYSTAL, 0);
  end
  u_bench.write_register(table_addr, (TABLE_CALIBRATION << 24) | (TIMED << 16), 0);
  for (int crystal = 0; crystal < CALIBRATION_ENTRIES; crystal++) begin
    int offset;
    offset = crystal == LEFT_CRYSTAL ? OFFSET_LATEST : crystal == RIGHT_CRYSTAL ? OFFSET_EARLIEST : 0;
    u_bench.write_register(table_data, CRYSTAL_ENABLE | (offset << OFFSET_SHIFT) | GAIN_ONE, 0);
  end

  // Heff is the 24-instant minimum with these windows
  policy = seed == 1 ? 0 : 1;
  void'(kgl_seq_set("window", WINDOW));
  void'(kgl_seq_set("policy", policy));
  void'(kgl_seq_set("cft_delay", CFT_DELAY));
  void'(kgl_seq_set("cft_fraction", CFT_FRACTION));
  void'(kgl_seq_set("m1", M1));
  void'(kgl_seq_set("trap_length", TRAP_LENGTH));
  void'(kgl_seq_set("gap", GAP));
  void'(kgl_seq_set("arrival_threshold", ARRIVAL_THRESHOLD));
  void'(kgl_seq_set_block(TIMED, "bypass", 0));
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);
  u_bench.run_sequence("coinc");
  u_bench.run_sequence("run");

  // Per event on the timed block: a slow pulse, a small pulse below the
  // arrival threshold 16 samples later and a fast pulse 8.5 samples after
  // that, which opens a hit 24 instants after the first. The small pulse
  // moves the second crossing back to its arrival, so the two singles end up
  // less than 2 x WINDOW apart. Partners on three other blocks meet both.
  pulses = "rate=0";
  for (int trial = 0; trial < EVENTS; trial++) begin
    start = real'(FIRST_EVENT + EVENT_SPACING * trial);
    pulses = {
      pulses,
      $sformatf(
          ";pulse=%0d:%.3f:0.95:2.0:0.25:0.25;pulse=%0d:%.3f:0.3:0.7:0.75:0.75;pulse=%0d:%.3f:0.6:0.7:0.75:0.75",
          TIMED,
          start,
          TIMED,
          start + 16.0,
          TIMED,
          start + 24.5
      ),
      $sformatf(
          ";pulse=%0d:%.3f:0.5:0.7:0.5:0.5;pulse=%0d:%.3f:0.4:0.7:0.5:0.5;pulse=%0d:%.3f:0.5:0.7:0.5:0.5",
          EARLY_PARTNER,
          start + 3.9,
          MULTIPLE_PARTNER,
          start + 4.2,
          LATE_PARTNER,
          start + 11.6
      )
    };
  end
  u_bench.start_traffic("poisson_8m", pulses, seed);
  u_bench.run_instants(FIRST_EVENT + EVENT_SPACING * EVENTS);
  u_bench.stop_traffic();
  u_bench.drain_and_check();

  overflows = u_bench.model_value[kgl_seq_global_address("window_overflows")];
  if (overflows == 0) begin
    u_bench.error("the model expects no window overflow");
  end
  $display("policy %0d: %0d window overflows, %0d killed multiples, %0d prompt records", policy,
           u_bench.register_value[kgl_seq_global_address("window_overflows")],
           u_bench.register_value[kgl_seq_global_address("killed_multiples")],
           u_bench.packets[PACKET_PROMPT]);

  // The small pulses give no arrival, so they stay out of the identity
  for (int b = 0; b < NUM_BLOCKS; b++) begin
    longint total;
    longint expected;
    total = 0;
    for (int i = 0; i < u_bench.OUTCOME_COUNTERS; i++) begin
      total += longint'(unsigned'(u_bench.counter_of(b, u_bench.outcome_name(i))));
    end
    expected = u_bench.injected[b] - (b == TIMED ? longint'(EVENTS) : 64'sd0);
    if (total != expected) begin
      u_bench.error(
          $sformatf(
          "block %0d: %0d arrivals expected, outcome counters sum to %0d", b, expected, total));
    end
  end
  u_bench.reconcile_singles(u_bench.all_blocks());
  u_bench.finish("tb_kgl_top_window_overflow");
endtask
