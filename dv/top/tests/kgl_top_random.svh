// Every register software can set drawn from the seed, random traffic and link, commits mid-run, against the model
if (1) begin : kgl_top_random
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int CHANNELS = 4;
  localparam int SETTINGS = 28;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLOCK_SPAN = 'h100;
  localparam int CTRL_INDEX = 0;
  localparam int WINDOWS_INDEX = 1;
  localparam int CFT_INDEX = 2;
  localparam int HOLDOFF_INDEX = 3;
  localparam int BASELINE_INDEX = 4;
  localparam int ARRIVAL_INDEX = 5;
  localparam int STUCK_INDEX = 6;
  localparam int TOKEN_INDEX = 7;
  localparam int BUFFER_INDEX = 8;
  localparam int COARSE_INDEX = 9;
  localparam int SNAPSHOT_INDEX = 10;
  localparam int WEIGHT_INDEX = 11;
  localparam int CHANNEL_INDEX = 12;
  localparam int INV_TAU1_INDEX = 16;
  localparam int INV_TAU2_INDEX = 20;
  localparam int THRESH_INDEX = 24;
  localparam int SINGLES_BIT = 4;
  localparam int BYPASS_BIT = 5;
  localparam int COINC_WINDOW_ADDRESS = 'h30;
  localparam int COINC_DELAY_ADDRESS = 'h34;
  localparam int COINC_POLICY_ADDRESS = 'h38;
  localparam int ENERGY_WINDOW_ADDRESS = 'h3C;
  localparam int ENERGY_SHIFT_ADDRESS = 'h40;
  localparam int HIGH_WATER_ADDRESS = 'h44;
  localparam int QUANTUM_ADDRESS = 'h50;
  localparam int TABLE_ADDR_ADDRESS = 'h60;
  localparam int TABLE_DATA_ADDRESS = 'h64;
  localparam int PAIR_MAP_ADDRESS = 'h80;
  localparam int SYNC_LOW_ADDRESS = 'h10;
  localparam int SYNC_HIGH_ADDRESS = 'h14;
  localparam int FRAME_PERIOD_ADDRESS = 'h20;
  localparam int STUCK_EVENTS_OFFSET = 'hB0;
  localparam int STATUS_OFFSET = 'h70;
  localparam int WATCH_MARGIN_CYCLES = 64;
  localparam int CONSTANT_INSTANTS = 400;
  localparam int BURSTS = 4;
  localparam int DELAY_MAX = 1024;
  localparam int WALK_ENTRIES = 32;
  localparam int POSITION_ENTRIES = 4096;
  localparam int CALIBRATION_ENTRIES = 256;
  localparam int TABLE_SPOT_READS = 8;
  localparam int MAX_TABLE_BLOCKS = 3;
  localparam int SETTLE_CYCLES = 6000;
  localparam int RUN_INSTANTS = 40_000;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  // Every hit of a block is at least 24 instants after the one before, and a
  // single waits in the buffer for at most about 243 instants, so a block
  // never holds more than 12 entries while the merge runs. A reservation or
  // cap of 16 is therefore never reached, and half the buffer is kept as the
  // shared pool. Which singles a block loses at its limit depends on release
  // timing, so the draws keep every block away from it (or refuse every
  // single of a block with reservation and cap both 0).
  localparam int SAFE_ENTRIES = 16;
  localparam int CAP_MAX = 1023;
  localparam int POOL_FLOOR = MERGE_DEPTH / 2;

  // The model knows nothing of the link, so a full coincidence queue, which
  // stalls the merge, must never happen. The link runs at full rate whenever
  // the model holds this many records that the stream has not yet shown, and
  // goes back to its drawn profile below the lower mark. A high-water mark at
  // or below 48 sends a queue ahead of the lower classes long before it is
  // full, and frames at least as long in instants as a mark is in beats leave
  // three quarters of a full-rate link to the other classes.
  localparam int RELIEF_RECORDS = 20;
  localparam int RESUME_RECORDS = 4;
  localparam int RELIEF_POLL_CYCLES = 64;
  localparam int HIGH_WATER_MAX = 48;
  localparam int FRAME_MIN = 2 + 2 * NUM_BLOCKS;

  int seed;
  int settings[BLOCKS][SETTINGS];
  bit table_block[BLOCKS];
  int pedestal[BLOCKS][CHANNELS];
  int walk[MAX_TABLE_BLOCKS][WALK_ENTRIES];
  int position[MAX_TABLE_BLOCKS][POSITION_ENTRIES];
  int calibration[MAX_TABLE_BLOCKS][CALIBRATION_ENTRIES];
  int table_of[BLOCKS];
  int window;
  int delay;
  int policy;
  int energy_window;
  int energy_shift;
  int high_water;
  int quantum[4];
  int pair_map[BLOCKS];
  int frame_period;
  int sync_low;
  int sync_high;
  bit run_singles;
  bit run_snapshot;
  bit link_running;
  int addresses[$];
  bit changed[int];
  bit watching;
  bit relieved;
  int reliefs;
  int commits;

  // Runs outside the suite can draw the largest threshold in place of every
  // negative one, with the rest of the seed's draws unchanged
  bit positive_thresholds = $test$plusargs("positive_thresholds");

  // Draws

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int uniform(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int log_uniform(input int low, input int high);
    real position;
    int value;
    position = real'($urandom_range(1_000_000)) / 1.0e6;
    value = int'($exp($ln(real'(low)) + position * ($ln(real'(high)) - $ln(real'(low)))));
    return value < low ? low : value > high ? high : value;
  endfunction

  // One end of the legal range each end_percent of the time, anywhere in it
  // whole_percent of the time, otherwise in the working range
  function automatic int field(input int low, input int high, input int work_low,
                               input int work_high, input int end_percent = 8,
                               input int whole_percent = 14);
    int roll;
    roll = int'($urandom_range(99));
    if (roll < end_percent) return low;
    if (roll < 2 * end_percent) return high;
    if (roll < 2 * end_percent + whole_percent) return uniform(low, high);
    return uniform(work_low, work_high);
  endfunction

  // Settings given at 14 bits, scaled to the sample width
  function automatic int scaled(input int value);
    return SAMPLE_WIDTH >= 14 ? value << (SAMPLE_WIDTH - 14) : value >> (14 - SAMPLE_WIDTH);
  endfunction

  function automatic int reserved_elsewhere(input int block);
    int sum;
    sum = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      if (b != block) sum += settings[b][BUFFER_INDEX] & 'hFF;
    end
    return sum;
  endfunction

  function automatic int draw_buffer(input int block);
    int budget;
    int reserved;
    int cap;
    budget = MERGE_DEPTH - POOL_FLOOR - reserved_elsewhere(block);
    if (budget < 0) budget = 0;
    if (chance(5)) return 0;
    if (chance(10) && budget >= SAFE_ENTRIES) reserved = uniform(SAFE_ENTRIES, budget);
    else if (chance(20)) reserved = 0;
    else reserved = uniform(0, budget < 12 ? budget : 12);
    if (reserved >= SAFE_ENTRIES) cap = field(0, CAP_MAX, 0, MERGE_DEPTH);
    else if (chance(30)) cap = MERGE_DEPTH;
    else cap = field(SAFE_ENTRIES, CAP_MAX, SAFE_ENTRIES, MERGE_DEPTH);
    return (cap << 16) | reserved;
  endfunction

  function automatic int draw_snapshot();
    int pre;
    int post;
    int prescale;
    pre = field(0, 32, 0, 8);
    post = pre == 32 ? 0 : field(pre == 0 ? 1 : 0, 32 - pre, 1, 32 - pre < 16 ? 32 - pre : 16);
    prescale = field(0, 255, 0, 4);
    return (prescale << 16) | (post << 8) | pre;
  endfunction

  // A full register image of one block. A later draw keeps the coarse offset,
  // which is run-static, and the singles-list bit, because whether a single
  // already in the buffer at the apply goes to the list depends on its release
  // cycle, which the specification leaves free.
  function automatic void draw_block(input int b, input bit first);
    int control;
    int m1;
    int m2;
    int length;
    int gap;
    int rate;
    int depth;
    int gain;
    int threshold;

    control = int'(chance(90));
    control |= int'(chance(30)) << 1;
    control |= int'(chance(50)) << 2;
    control |= int'(chance(35)) << 3;
    control |= (first ? int'(chance(75)) : (settings[b][CTRL_INDEX] >> SINGLES_BIT) & 1) << SINGLES_BIT;
    control |= int'(!table_block[b] || chance(25)) << BYPASS_BIT;
    settings[b][CTRL_INDEX] = control;

    m1 = field(2, 32, 6, 24);
    m2 = field(2, 32, 4, 16);
    length = field(2, 32, 4, 24);
    gap = field(0, 63, 0, 10);
    settings[b][WINDOWS_INDEX] = (gap << 24) | (length << 16) | (m2 << 8) | m1;
    settings[b][CFT_INDEX] = (field(0, 31, 0, 31) << 16) | (field(0, 255, 90, 115) << 8) |
        field(1, 8, 1, 3);
    settings[b][HOLDOFF_INDEX] = field(0, 255, 24, 80);
    settings[b][BASELINE_INDEX] = field(0, 7, 0, 4);
    settings[b][ARRIVAL_INDEX] = chance(84) ? log_uniform(scaled(120), scaled(3000)) :
        field(0, 'hFFFFF, 0, 'hFFFFF, 30, 40);
    settings[b][STUCK_INDEX] = chance(50) ? 0 : field(1, 'hFFFF, 2, 200, 15, 20);

    depth = chance(60) ? 0 : field(1, 255, 1, 16);
    rate = chance(80) ? log_uniform(20, 3000) : field(0, 'hFFFF, 0, 'hFFFF, 30, 40);
    settings[b][TOKEN_INDEX] = (depth << 16) | rate;
    settings[b][BUFFER_INDEX] = 0;
    settings[b][BUFFER_INDEX] = draw_buffer(b);
    if (first) begin
      settings[b][COARSE_INDEX] = field(-512, 511, -16, 16) & 'h3FF;
    end
    settings[b][SNAPSHOT_INDEX] = draw_snapshot();
    settings[b][WEIGHT_INDEX] = (field(0, 255, 1, 8) << 8) | field(0, 255, 1, 8);

    for (int c = 0; c < CHANNELS; c++) begin
      int code;
      if (chance(95)) code = pedestal[b][c] + scaled(uniform(-4, 4));
      else code = field(0, 'hFFFF, 0, (1 << SAMPLE_WIDTH) - 1, 25, 20);
      gain = field(0, 'hFFFF, 8000, 32000, 3, 10);
      settings[b][CHANNEL_INDEX+c] = (gain << 16) | (code & 'hFFFF);
      settings[b][INV_TAU1_INDEX+c] = field(0, 'hFFFF, 11_000, 15_000, 3, 10);
      settings[b][INV_TAU2_INDEX+c] = field(0, 'hFFFF, 0, 3000, 5, 10);
      threshold = chance(90) ? log_uniform(scaled(30), scaled(400)) :
          field(-'h80000, 'h7FFFF, 0, 'h7FFFF, 25, 20);
      if (threshold < 0 && positive_thresholds) threshold = 'h7FFFF;
      settings[b][THRESH_INDEX+c] = threshold & 'hFFFFF;
    end
  endfunction

  function automatic void draw_tables(input int t);
    for (int i = 0; i < WALK_ENTRIES; i++) walk[t][i] = field(0, 255, 0, 255) & 'hFF;
    for (int i = 0; i < POSITION_ENTRIES; i++) position[t][i] = uniform(0, 255);
    for (int i = 0; i < CALIBRATION_ENTRIES; i++) begin
      calibration[t][i] = (int'(chance(85)) << 24) | ((field(-128, 127, -32, 32) & 'hFF) << 16) |
          field(0, 'hFFFF, 12_000, 22_000, 3, 10);
    end
  endfunction

  function automatic void draw_global();
    int low;
    int high;
    int delay_min;

    window = field(0, 255, 64, 255);
    delay_min = (2 * window) / 64 + 1;
    delay = field(delay_min, DELAY_MAX, 64, 512);
    policy = uniform(0, 3) | (int'(chance(85)) << 4) | (int'(chance(75)) << 5);
    energy_shift = field(0, 15, SAMPLE_WIDTH - 13, SAMPLE_WIDTH - 9);
    low = chance(45) ? 0 : field(0, 'hFFFF, 1, 4000);
    high = chance(45) ? 'hFFFF : field(0, 'hFFFF, 2000, 'hFFFF);
    energy_window = (high << 16) | low;
    high_water = field(0, HIGH_WATER_MAX, 1, HIGH_WATER_MAX);
    for (int q = 0; q < 4; q++) quantum[q] = field(0, 'hFFFF, 16, 256);
    for (int b = 0; b < BLOCKS; b++) begin
      int keep;
      keep = uniform(30, 95);
      pair_map[b] = -1;
      if (chance(40)) begin
        for (int j = 0; j < 32; j++) begin
          if (!chance(keep)) pair_map[b] &= ~(1 << j);
        end
      end
    end
    case ($urandom_range(9))
      0, 1: frame_period = 0;
      2, 3: frame_period = uniform(FRAME_MIN, 4 * FRAME_MIN);
      4, 5, 6, 7: frame_period = log_uniform(4 * FRAME_MIN, 5000);
      8: frame_period = log_uniform(5000, 1_000_000_000);
      default: frame_period = int'($urandom() | FRAME_MIN);
    endcase
    case ($urandom_range(4))
      0, 1: begin
        sync_high = 'hFFFF;
        sync_low = -uniform(SETTLE_CYCLES / 4, SETTLE_CYCLES / 4 + RUN_INSTANTS);
      end
      2: begin
        sync_high = 0;
        sync_low = 0;
      end
      default: begin
        sync_high = uniform(0, 'hFFFF);
        sync_low = int'($urandom());
      end
    endcase
    run_singles = chance(80);
    run_snapshot = chance(40);
  endfunction

  // Generator options: every block with pulses of its own rate and noise,
  // a second pulse on some arrivals for pile-up, random pairs near the
  // prompt or near the delayed window, bursts of pairs near the other one,
  // and sometimes clipped pulses
  function automatic string traffic();
    string options;
    int low;
    real spread;
    real centre;

    low = uniform(0, 300);
    options = $sformatf("amplitude=uniform:%0.3f:%0.3f", real'(low) / 1000.0,
                        real'(uniform(low + 50, 1000)) / 1000.0);
    for (int b = 0; b < BLOCKS; b++) begin
      options = {
        options,
        $sformatf(
            ";rate.%0d=%0d;sigma.%0d=%0.2f;follow.%0d=%0.2f",
            b,
            chance(10) ? 20_000 : log_uniform(100_000, 3_000_000),
            b,
            chance(10) ? 0.0 : real'(uniform(5, 40)) / 10.0,
            b,
            chance(40) ? 0.0 : real'(uniform(0, 50)) / 100.0
        )
      };
    end
    options = {options, $sformatf(";follow_gap=%0d:%0d", uniform(4, 12), uniform(12, 60))};
    spread = real'(uniform(0, chance(70) ? 100 : 400)) / 100.0;
    centre = chance(70) ? 0.0 : real'(delay);
    if (centre + spread > real'(DELAY_MAX)) spread = real'(DELAY_MAX) - centre;
    options = {
      options,
      $sformatf(
          ";pair_rate=%0d;pair_time=%0.2f:%0.2f",
          log_uniform(500_000, 4_000_000),
          centre - spread,
          centre + spread
      )
    };
    for (int k = 0; k < BURSTS; k++) begin
      int first;
      real delta;
      first = uniform(0, BLOCKS - 2);
      delta = centre == 0.0 ? real'(delay) - real'(uniform(0, 50)) / 100.0 :
          real'(uniform(-50, 50)) / 100.0;
      options = {
        options,
        $sformatf(
            ";pair_burst=%0d:%0d:%0.2f:%0d",
            uniform(100, RUN_INSTANTS - 2000),
            uniform(1, (BLOCKS - first) / 2),
            delta,
            first
        )
      };
    end
    if (chance(30)) begin
      options = {
        options,
        $sformatf(
            ";overrange=%0.3f:%0.2f", real'(uniform(5, 150)) / 1000.0, real'(uniform(100, 300)) / 100.0)
      };
    end
    return options;
  endfunction

  // Register access

  function automatic int block_address(input int block, input int index);
    return BLOCK_BASE + BLOCK_SPAN * block + 4 * index;
  endfunction

  // Read back, compared with the value written and with the model
  task automatic read_back(input int address, input int value);
    int rtl_error;
    int rtl_data;
    int model_error;
    int model_data;
    u_bench.apb_access(ACCESS_READ, address, 0, 0, rtl_error, rtl_data, model_error, model_data);
    u_bench.check_access(ACCESS_READ, address, value, 0, 1, rtl_error, rtl_data, model_error,
                         model_data);
  endtask

  task automatic write_tables();
    int t;
    t = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      if (!table_block[b]) continue;
      u_bench.write_register(TABLE_ADDR_ADDRESS, b << 16, 0);
      for (int i = 0; i < WALK_ENTRIES; i++) u_bench.write_register(TABLE_DATA_ADDRESS, walk[t][i], 0);
      u_bench.write_register(TABLE_ADDR_ADDRESS, (1 << 24) | (b << 16), 0);
      for (int i = 0; i < POSITION_ENTRIES; i++) begin
        u_bench.write_register(TABLE_DATA_ADDRESS, position[t][i], 0);
      end
      u_bench.write_register(TABLE_ADDR_ADDRESS, (2 << 24) | (b << 16), 0);
      for (int i = 0; i < CALIBRATION_ENTRIES; i++) begin
        u_bench.write_register(TABLE_DATA_ADDRESS, calibration[t][i], 0);
      end
      t++;
    end
  endtask

  // A few entries of each table at random indices
  task automatic read_tables();
    int t;
    t = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      if (!table_block[b]) continue;
      for (int k = 0; k < TABLE_SPOT_READS; k++) begin
        int i;
        i = uniform(0, WALK_ENTRIES - 1);
        u_bench.write_register(TABLE_ADDR_ADDRESS, (b << 16) | i, 0);
        read_back(TABLE_DATA_ADDRESS, walk[t][i]);
        i = uniform(0, POSITION_ENTRIES - 1);
        u_bench.write_register(TABLE_ADDR_ADDRESS, (1 << 24) | (b << 16) | i, 0);
        read_back(TABLE_DATA_ADDRESS, position[t][i]);
        i = uniform(0, CALIBRATION_ENTRIES - 1);
        u_bench.write_register(TABLE_ADDR_ADDRESS, (2 << 24) | (b << 16) | i, 0);
        read_back(TABLE_DATA_ADDRESS, calibration[t][i]);
      end
      t++;
    end
  endtask

  // The largest delay first, so no intermediate pair breaks the delay rule
  task automatic write_global();
    u_bench.write_register(COINC_DELAY_ADDRESS, DELAY_MAX, 0);
    u_bench.write_register(COINC_WINDOW_ADDRESS, window, 0);
    u_bench.write_register(COINC_DELAY_ADDRESS, delay, 0);
    u_bench.write_register(COINC_POLICY_ADDRESS, policy, 0);
    u_bench.write_register(ENERGY_WINDOW_ADDRESS, energy_window, 0);
    u_bench.write_register(ENERGY_SHIFT_ADDRESS, energy_shift, 0);
    u_bench.write_register(HIGH_WATER_ADDRESS, high_water, 0);
    for (int q = 0; q < 4; q++) u_bench.write_register(QUANTUM_ADDRESS + 4 * q, quantum[q], 0);
    for (int b = 0; b < BLOCKS; b++) u_bench.write_register(PAIR_MAP_ADDRESS + 4 * b, pair_map[b], 0);
    u_bench.write_register(SYNC_LOW_ADDRESS, sync_low, 0);
    u_bench.write_register(SYNC_HIGH_ADDRESS, sync_high, 0);
    u_bench.write_register(FRAME_PERIOD_ADDRESS, frame_period, 0);
  endtask

  task automatic read_global();
    read_back(COINC_WINDOW_ADDRESS, window);
    read_back(COINC_DELAY_ADDRESS, delay);
    read_back(COINC_POLICY_ADDRESS, policy);
    read_back(ENERGY_WINDOW_ADDRESS, energy_window);
    read_back(ENERGY_SHIFT_ADDRESS, energy_shift);
    read_back(HIGH_WATER_ADDRESS, high_water);
    for (int q = 0; q < 4; q++) read_back(QUANTUM_ADDRESS + 4 * q, quantum[q]);
    for (int b = 0; b < BLOCKS; b++) read_back(PAIR_MAP_ADDRESS + 4 * b, pair_map[b]);
    read_back(SYNC_LOW_ADDRESS, sync_low);
    read_back(SYNC_HIGH_ADDRESS, sync_high);
    read_back(FRAME_PERIOD_ADDRESS, frame_period);
  endtask

  // Every setting of the block, its control word last
  task automatic write_block(input int b, input bit with_static);
    for (int i = 1; i < SETTINGS; i++) begin
      if (i != COARSE_INDEX || with_static) begin
        u_bench.write_register(block_address(b, i), settings[b][i], 0);
      end
    end
    u_bench.write_register(block_address(b, CTRL_INDEX), settings[b][CTRL_INDEX], 0);
  endtask

  task automatic read_block(input int b);
    for (int i = 0; i < SETTINGS; i++) read_back(block_address(b, i), settings[b][i]);
  endtask

  function automatic void print_block(input string when, input int b);
    $display("%s block %0d: ctrl %02h windows %08h cft %06h holdoff %0d baseline %0d arrival %05h stuck %0d token %06h buffer %07h coarse %03h snapshot %06h weight %04h",
             when, b, settings[b][CTRL_INDEX], settings[b][WINDOWS_INDEX], settings[b][CFT_INDEX],
             settings[b][HOLDOFF_INDEX], settings[b][BASELINE_INDEX], settings[b][ARRIVAL_INDEX],
             settings[b][STUCK_INDEX], settings[b][TOKEN_INDEX], settings[b][BUFFER_INDEX],
             settings[b][COARSE_INDEX], settings[b][SNAPSHOT_INDEX], settings[b][WEIGHT_INDEX]);
    $display("%s block %0d: channel %08h %08h %08h %08h tau1 %0d %0d %0d %0d tau2 %0d %0d %0d %0d thresh %05h %05h %05h %05h",
             when, b, settings[b][CHANNEL_INDEX], settings[b][CHANNEL_INDEX+1],
             settings[b][CHANNEL_INDEX+2], settings[b][CHANNEL_INDEX+3],
             settings[b][INV_TAU1_INDEX], settings[b][INV_TAU1_INDEX+1],
             settings[b][INV_TAU1_INDEX+2], settings[b][INV_TAU1_INDEX+3],
             settings[b][INV_TAU2_INDEX], settings[b][INV_TAU2_INDEX+1],
             settings[b][INV_TAU2_INDEX+2], settings[b][INV_TAU2_INDEX+3],
             settings[b][THRESH_INDEX], settings[b][THRESH_INDEX+1], settings[b][THRESH_INDEX+2],
             settings[b][THRESH_INDEX+3]);
  endfunction

  // Link

  function automatic int records_held();
    int prompts;
    int delayed_records;
    prompts = kgl_dpi_expect_count(u_bench.model, CLASS_PROMPT, 0);
    delayed_records = kgl_dpi_expect_count(u_bench.model, CLASS_DELAYED, 0);
    return prompts > delayed_records ? prompts : delayed_records;
  endfunction

  function automatic int draw_link();
    case ($urandom_range(19))
      0, 1: return LINK_FULL;
      2, 3, 4, 5, 6, 7: return LINK_10G;
      8, 9, 10, 11: return LINK_RANDOM;
      12, 13, 14, 15, 16: begin
        u_bench.link.stall_period = longint'(uniform(2000, 60_000));
        u_bench.link.stall_length = u_bench.link.stall_period * longint'(uniform(10, 90)) / 100;
        return LINK_STALL;
      end
      default: begin
        u_bench.link.throttled_beats = uniform(1, 24);
        return LINK_THROTTLED;
      end
    endcase
  endfunction

  // Drawn profiles for drawn spans, overruled at full rate while records pile up
  task automatic drive_link();
    int profile;
    int span;
    while (link_running) begin
      profile = draw_link();
      if (!relieved) u_bench.link.set_profile_number(profile);
      span = log_uniform(1000, 40_000);
      for (int waited = 0; waited < span && link_running; waited += RELIEF_POLL_CYCLES) begin
        u_bench.wait_cycles(RELIEF_POLL_CYCLES);
        if (!relieved && records_held() >= RELIEF_RECORDS) begin
          relieved = 1'b1;
          reliefs++;
          u_bench.link.set_profile(LINK_FULL);
        end else if (relieved && records_held() <= RESUME_RECORDS) begin
          relieved = 1'b0;
          u_bench.link.set_profile_number(profile);
        end
      end
    end
    u_bench.link.set_profile(LINK_FULL);
  endtask

  // End of run

  // Reads a register of the model as software would, with no side effect for these addresses
  function automatic int model_read(input int address);
    int value;
    void'(kgl_dpi_apb_read(u_bench.model, address, value));
    return value;
  endfunction

  // Stuck entries and the end of a settle go on with the run bit clear, and
  // the cycle in which a register shows them is not specified. These
  // registers are compared only when the model kept them unchanged from
  // before to after the counter reads.
  function automatic bit watched(input int address);
    int offset;
    if (address == kgl_seq_global_address("status") || address == kgl_seq_global_address("commit")) begin
      return 1'b1;
    end
    if (address < BLOCK_BASE) return 1'b0;
    offset = (address - BLOCK_BASE) % BLOCK_SPAN;
    return offset == STUCK_EVENTS_OFFSET || offset == STATUS_OFFSET;
  endfunction

  task automatic watch_model();
    int last[int];
    foreach (addresses[i]) last[addresses[i]] = model_read(addresses[i]);
    while (watching) begin
      @(posedge u_bench.clk);
      foreach (addresses[i]) begin
        int value;
        value = model_read(addresses[i]);
        if (value != last[addresses[i]]) changed[addresses[i]] = 1'b1;
        last[addresses[i]] = value;
      end
    end
  endtask

  // The counter reads of the bench's end of run, with the watched registers compared afterwards
  task automatic read_counters();
    int kind;
    int address;
    int data;
    int strobe;
    int expect_error;
    int check;
    int rtl_error[int];
    int rtl_data[int];
    int model_error[int];
    int model_data[int];
    int unsettled;

    addresses.delete();
    for (int b = 0; b < BLOCKS; b++) begin
      addresses.push_back(BLOCK_BASE + BLOCK_SPAN * b + STUCK_EVENTS_OFFSET);
      addresses.push_back(BLOCK_BASE + BLOCK_SPAN * b + STATUS_OFFSET);
    end
    addresses.push_back(kgl_seq_global_address("status"));
    addresses.push_back(kgl_seq_global_address("commit"));
    changed.delete();
    u_bench.register_value.delete();
    u_bench.model_value.delete();
    watching = 1'b1;
    fork
      watch_model();
    join_none
    u_bench.wait_cycles(WATCH_MARGIN_CYCLES);
    void'(kgl_seq_build("counters"));
    while (kgl_seq_next(kind, address, data, strobe, expect_error, check) != 0) begin
      int read_error;
      int read_data;
      int expected_error;
      int expected_data;
      u_bench.apb_access(kind, address, data, strobe, read_error, read_data, expected_error,
                         expected_data);
      if (watched(address)) begin
        rtl_error[address] = read_error;
        rtl_data[address] = read_data;
        model_error[address] = expected_error;
        model_data[address] = expected_data;
      end else begin
        u_bench.check_access(kind, address, data, expect_error, check, read_error, read_data,
                             expected_error, expected_data);
      end
    end
    u_bench.wait_cycles(WATCH_MARGIN_CYCLES);
    watching = 1'b0;
    u_bench.wait_cycles(2);

    unsettled = 0;
    foreach (addresses[i]) begin
      address = addresses[i];
      if (changed.exists(address)) begin
        u_bench.register_value[address] = rtl_data[address];
        u_bench.model_value[address] = model_data[address];
        $display("note: %04h not compared, the model changed it during the reads", address);
        unsettled++;
      end else begin
        u_bench.check_access(ACCESS_READ, address, 0, EXPECT_MODEL, 0, rtl_error[address],
                             rtl_data[address], model_error[address], model_data[address]);
      end
    end

    for (int b = 0; b < BLOCKS; b++) begin
      int rtl_sum;
      int model_sum;
      rtl_sum = u_bench.counter_of(b, "accepted") + u_bench.counter_of(b, "buffer_full_drop");
      model_sum = u_bench.model_counter_of(b, "accepted") +
          u_bench.model_counter_of(b, "buffer_full_drop");
      if (rtl_sum != model_sum) begin
        u_bench.error($sformatf("block %0d accepted plus buffer-full %0d, the model has %0d", b,
                                rtl_sum, model_sum));
      end
      u_bench.check_snapshot_drops(b);
    end
  endtask

  // Every lane then carries its pedestal alone, so stuck channels stay stuck
  // and no settle is held up by noise while the counters are read
  task automatic end_run();
    u_bench.run_sequence("stop");
    u_bench.wait_idle();
    u_bench.start_traffic("poisson_8m", "rate=0;sigma=0", seed);
    u_bench.run_instants(CONSTANT_INSTANTS);
    u_bench.wait_stream_quiet();
    kgl_dpi_finish(u_bench.model);
    if (kgl_dpi_check_finish(u_bench.model) != u_bench.model_errors_seen) begin
      u_bench.model_mismatch();
    end
    read_counters();
  endtask

  // Commits

  // New shadow settings for one to four blocks, sometimes with new quanta
  task automatic commit_new(input int instant);
    int mask;
    int count;
    mask = 0;
    count = uniform(1, 4);
    for (int k = 0; k < count; k++) mask |= 1 << uniform(0, BLOCKS - 1);
    for (int b = 0; b < BLOCKS; b++) begin
      if (((mask >> b) & 1) == 0) continue;
      draw_block(b, 1'b0);
      print_block($sformatf("commit %0d at instant %0d", commits, instant), b);
      write_block(b, 1'b0);
      read_block(b);
    end
    if (chance(50)) begin
      for (int q = 0; q < 4; q++) begin
        quantum[q] = field(0, 'hFFFF, 16, 256);
        u_bench.write_register(QUANTUM_ADDRESS + 4 * q, quantum[q], 0);
      end
    end
    u_bench.write_register(kgl_seq_global_address("commit"), mask, 0);
    $display("commit %0d at instant %0d: blocks %08h", commits, instant, mask);
    commits++;
  endtask

  task automatic run();
    int tables;
    int commit_at[2];
    int singles_mask;
    longint accepted;
    string options;

    seed = test_seed();
    for (int b = 0; b < BLOCKS; b++) u_bench.skew[b] = uniform(0, 3);
    u_bench.setup(seed, CYCLE_LIMIT);
    u_bench.reset_chip(4);
    u_bench.wait_release();

    // Configuration, then every register read back
    tables = uniform(1, MAX_TABLE_BLOCKS);
    for (int b = 0; b < BLOCKS; b++) begin
      table_block[b] = 1'b0;
      settings[b][BUFFER_INDEX] = 0;
      for (int c = 0; c < CHANNELS; c++) begin
        pedestal[b][c] = kgl_wg_pedestal(u_bench.quiet_generator, CHANNELS * b + c);
      end
    end
    for (int t = 0; t < tables; t++) table_block[uniform(0, BLOCKS - 1)] = 1'b1;
    tables = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      if (table_block[b]) draw_tables(tables++);
    end
    draw_global();
    for (int b = 0; b < BLOCKS; b++) begin
      draw_block(b, 1'b1);
      print_block("start", b);
    end
    $display("start: window %0d delay %0d policy %02h energy window %08h shift %0d high water %0d quanta %0d %0d %0d %0d frame %0d sync %04h%08h ctrl singles %0b snapshot %0b",
             window, delay, policy, energy_window, energy_shift, high_water, quantum[0], quantum[1],
             quantum[2], quantum[3], frame_period, sync_high, sync_low, run_singles, run_snapshot);
    write_tables();
    read_tables();
    write_global();
    read_global();
    for (int b = 0; b < BLOCKS; b++) write_block(b, 1'b1);
    for (int b = 0; b < BLOCKS; b++) read_block(b);
    u_bench.write_register(kgl_seq_global_address("commit"), u_bench.all_blocks(), 0);
    void'(kgl_seq_set("run_singles", int'(run_singles)));
    void'(kgl_seq_set("run_snapshot", int'(run_snapshot)));
    u_bench.pulse_sync();
    u_bench.wait_cycles(SETTLE_CYCLES);

    // The run, with the link and the commits drawn
    commits = 0;
    reliefs = 0;
    relieved = 1'b0;
    link_running = 1'b1;
    fork
      drive_link();
    join_none
    commit_at[0] = uniform(RUN_INSTANTS / 8, RUN_INSTANTS / 2);
    commit_at[1] = chance(50) ? uniform(commit_at[0] + 1, RUN_INSTANTS * 7 / 8) : RUN_INSTANTS;
    options = traffic();
    $display("traffic: %s", options);
    u_bench.run_sequence("run");
    u_bench.start_traffic("b2b_pairs", options, seed);
    u_bench.run_instants(commit_at[0]);
    commit_new(commit_at[0]);
    if (commit_at[1] < RUN_INSTANTS) begin
      u_bench.run_instants(commit_at[1] - commit_at[0]);
      commit_new(commit_at[1]);
      u_bench.run_instants(RUN_INSTANTS - commit_at[1]);
    end else begin
      u_bench.run_instants(RUN_INSTANTS - commit_at[0]);
    end
    u_bench.stop_traffic();
    link_running = 1'b0;
    u_bench.wait_cycles(2 * RELIEF_POLL_CYCLES);
    end_run();

    // Singles lists of the blocks that had theirs on throughout
    singles_mask = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      if (run_singles && ((settings[b][CTRL_INDEX] >> SINGLES_BIT) & 1) != 0) singles_mask |= 1 << b;
    end
    u_bench.reconcile_singles(singles_mask);

    accepted = 0;
    $display("block accepted pileup drain admission bufferfull invalid disabled notime dead stuck overrange listdrop snapdrop");
    for (int b = 0; b < BLOCKS; b++) begin
      accepted += longint'(u_bench.counter_of(b, "accepted"));
      $display("%5d %8d %6d %5d %9d %10d %7d %8d %6d %6d %5d %9d %8d %8d", b, u_bench.counter_of(
               b, "accepted"), u_bench.counter_of(b, "pileup"), u_bench.counter_of(b, "drain_loss"),
               u_bench.counter_of(b, "admission_drop"), u_bench.counter_of(b, "buffer_full_drop"),
               u_bench.counter_of(b, "invalid_energy"), u_bench.counter_of(b, "disabled_crystal"),
               u_bench.counter_of(b, "no_time"), u_bench.counter_of(b, "dead_time"),
               u_bench.counter_of(b, "stuck_events"), u_bench.counter_of(b, "overrange"),
               u_bench.counter_of(b, "singles_list_drop"), u_bench.counter_of(b, "snapshot_drop"));
    end
    $display("random: %0d singles accepted, %0d commits, link at full rate %0d times for queued records",
             accepted, commits, reliefs);
    if (accepted == 0) begin
      u_bench.error("no block accepted a single, so the comparison shows nothing");
    end
    u_bench.finish("tb_kgl_top_random");
  endtask
end

task automatic kgl_top_random_body();
  kgl_top_random.run();
endtask
