// Lane testbench: controller stand-in, stimulus and checks against the C model
package kgl_lane_tb_pkg;
  import kgl_pkg::*;

  // C reference model
  import "DPI-C" function int kgl_dpi_new(
    input int num_blocks,
    input int sample_width,
    input int merge_depth
  );
  import "DPI-C" function void kgl_dpi_reset(input int id);
  import "DPI-C" function int kgl_dpi_apb_write(
    input int id,
    input int address,
    input int data,
    input int strobe
  );
  import "DPI-C" function int kgl_dpi_apb_read(
    input  int id,
    input  int address,
    output int data
  );
  import "DPI-C" function void kgl_dpi_config_write(
    input int id,
    input int address,
    input int data
  );
  import "DPI-C" function void kgl_dpi_table_write(
    input int id,
    input int table_id,
    input int block,
    input int index,
    input int value
  );
  import "DPI-C" function void kgl_dpi_lane(
    input int id,
    input int block,
    input int valid,
    input int tag,
    input int sample
  );
  import "DPI-C" function void kgl_dpi_cycle(
    input int id,
    input int sync
  );
  import "DPI-C" function longint kgl_dpi_count(input int id);
  import "DPI-C" function int kgl_dpi_state(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_heff(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_commit_taken(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_counter(
    input int id,
    input int block,
    input int offset
  );
  import "DPI-C" function int kgl_dpi_hit_count(
    input int id,
    input int block
  );
  import "DPI-C" function longint kgl_dpi_hit_time(
    input int id,
    input int block
  );
  import "DPI-C" function longint kgl_dpi_hit_arrival(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_hit_energy(
    input int id,
    input int block,
    input int channel
  );
  import "DPI-C" function int kgl_dpi_hit_timing_channel(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_hit_qualified(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_hit_flags(
    input int id,
    input int block
  );
  import "DPI-C" function void kgl_dpi_hit_pop(
    input int id,
    input int block
  );

  import "DPI-C" function int kgl_dpi_expect_count(
    input int id,
    input int class_id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_expect_length(
    input int id,
    input int class_id,
    input int block
  );
  import "DPI-C" function longint kgl_dpi_expect_beat(
    input int id,
    input int class_id,
    input int block,
    input int beat
  );
  import "DPI-C" function void kgl_dpi_expect_pop(
    input int id,
    input int class_id,
    input int block
  );

  // Waveform generator
  import "DPI-C" function int kgl_wg_set_preset(input string name);
  import "DPI-C" function int kgl_wg_set_option(input string text);
  import "DPI-C" function int kgl_wg_set_seed(input int seed);
  import "DPI-C" function int kgl_wg_set_blocks(input int blocks);
  import "DPI-C" function int kgl_wg_set_width(input int width);
  import "DPI-C" function int kgl_wg_create();
  import "DPI-C" function void kgl_wg_destroy(input int handle);
  import "DPI-C" function int kgl_wg_next_cycle(input int handle);
  import "DPI-C" function int kgl_wg_lane_valid(
    input int handle,
    input int lane
  );
  import "DPI-C" function int kgl_wg_lane_tag(
    input int handle,
    input int lane
  );
  import "DPI-C" function int kgl_wg_lane_sample(
    input int handle,
    input int lane
  );
  import "DPI-C" function int kgl_wg_pedestal(
    input int handle,
    input int channel
  );

  // Directed pulses on top of a generator run
  import "DPI-C" function void kgl_lp_clear();
  import "DPI-C" function int kgl_lp_add(
    input real t0,
    input real amplitude,
    input real x,
    input real y
  );
  import "DPI-C" function int kgl_lp_level(
    input int instant,
    input int channel
  );

  // Register offsets
  localparam int REG_CTRL = 'h008;
  localparam int REG_STATUS = 'h00C;
  localparam int REG_SYNC_VALUE_LO = 'h010;
  localparam int REG_SYNC_VALUE_HI = 'h014;
  localparam int REG_COMMIT = 'h028;
  localparam int BLOCK_BASE = 'h1000;
  localparam int BLK_CTRL = 'h00;
  localparam int BLK_WINDOWS = 'h04;
  localparam int BLK_CFT = 'h08;
  localparam int BLK_HOLDOFF = 'h0C;
  localparam int BLK_BASELINE = 'h10;
  localparam int BLK_ARRIVAL_THRESH = 'h14;
  localparam int BLK_STUCK_LIMIT = 'h18;
  localparam int BLK_SNAPSHOT = 'h28;
  localparam int BLK_WEIGHT = 'h2C;
  localparam int BLK_CHANNEL = 'h30;
  localparam int BLK_INV_TAU1 = 'h40;
  localparam int BLK_INV_TAU2 = 'h50;
  localparam int BLK_THRESH = 'h60;
  localparam int BLK_STATUS = 'h70;
  localparam int BLOCK_WORDS = BLK_STATUS / 4;
  localparam int TABLE_WALK_ID = 0;
  localparam int CTRL_SNAPSHOT = 'h4;
  localparam int STATUS_IDLE = 'h1;
  localparam int BLK_CTRL_SNAPSHOT = 'h8;
  localparam int CLASS_SNAPSHOT = 3;
  localparam int ALL_STROBES = 'hF;

  // Model and generator builds
  localparam int MODEL_BLOCKS = 1;
  localparam int MODEL_MERGE_DEPTH = 128;
  localparam int GENERATOR_BLOCKS = 4;
  localparam int LANE = 0;

  // Lane settings of the directed cases
  localparam int UNITY_GAIN = 16384;
  // 1 - exp(-1/4.5) in units of 2^-16, which flattens the generator's LYSO tail
  localparam int INV_TAU_MATCHED = 13059;
  localparam int DEFAULT_ARRIVAL = 150;
  localparam int DEFAULT_THRESHOLD = 48;
  localparam int DEFAULT_FRACTION = 102;

  // Stimulus and check timing
  localparam real PULSE_PHASE = 0.25;
  localparam int ORIGIN_MARGIN = 16;
  localparam int TAIL_INSTANTS = 400;
  localparam int CATCH_UP_CYCLES = 4000;
  localparam int SETTLE_LIMIT_CYCLES = 40000;
  localparam int SYNC_READY_LIMIT = 40000;
  localparam int TRACE_LISTING = 24;
  localparam int RESET_CYCLES = 7;
  localparam int WALK_READ_WAIT = 4;
  localparam int STALE_HIT_CYCLES = 512;
  localparam int MAX_REPORTS = 12;
  localparam longint MATCH_WINDOW = 64 * 16;
  localparam int LOCK_GAP_CYCLES = 8 * INSTANT_CYCLES;
  localparam int COMMIT_ACK_LIMIT = 2 * HOLDOFF_MAX * INSTANT_CYCLES + 2000;
  localparam int COMMIT_SINGLE_WAIT = 4 * INSTANT_CYCLES;
  localparam int SNAP_POP_WAIT = 2;
  localparam int DRAIN_INSTANTS = 32;

  // Delays of lane_ctrl_state from channel 0 of the first instant of a state, or
  // from the sample or step that changes it, as the lane design gives them
  localparam int SHOW_BUSY_CHANGE = 18;
  localparam int SHOW_SETTLE_END = 20;
  localparam int SHOW_DRAIN_SETTLE = 22;
  localparam int SHOW_LOCK_LOSS = 19;
  localparam int SHOW_TIME_DRAIN = 18;

  // Lane counters, in the order the event strobes add to them
  typedef enum int {
    COUNT_PILEUP,
    COUNT_DRAIN_LOSS,
    COUNT_NO_TIME,
    COUNT_DEAD_TIME,
    COUNT_TAG_ERRORS,
    COUNT_OVERRANGE,
    COUNT_STUCK_EVENTS,
    COUNT_SNAPSHOT_DROP,
    COUNTERS
  } counter_e;

  function automatic int counter_offset(counter_e counter);
    case (counter)
      COUNT_PILEUP: return 'h84;
      COUNT_DRAIN_LOSS: return 'h88;
      COUNT_NO_TIME: return 'hA0;
      COUNT_DEAD_TIME: return 'hA4;
      COUNT_TAG_ERRORS: return 'hA8;
      COUNT_OVERRANGE: return 'hAC;
      COUNT_STUCK_EVENTS: return 'hB0;
      default: return 'hB8;
    endcase
  endfunction

  function automatic string counter_name(int counter);
    counter_e value = counter_e'(counter);
    return value.name();
  endfunction

  function automatic string state_name(int state);
    kgl_block_state_e value = kgl_block_state_e'(state);
    return value.name();
  endfunction

  typedef struct {
    int channel;
    int first;
    int last;
    int code;
  } stuck_window_t;

  typedef struct {
    int cycle;
    bit wrong_tag;
    int quiet_cycles;
  } tag_fault_t;

  // A run of one state from its first cycle. For the model that is the cycle in
  // which the lane must show it, and a run of a locked lane counts its instants.
  typedef struct {
    int state;
    int cycle;
    int instants;
  } trace_entry_t;

  // Per-block register words as software writes them
  class lane_settings;
    int unsigned word[BLOCK_WORDS];

    function new();
      foreach (word[index]) begin
        word[index] = 0;
      end
      word[BLK_WINDOWS/4] = 32'h0408_1010;
      word[BLK_CFT/4] = 32'h0000_6602;
      word[BLK_HOLDOFF/4] = 24;
      word[BLK_BASELINE/4] = 4;
      word[BLK_ARRIVAL_THRESH/4] = 32'h400;
      word[BLK_SNAPSHOT/4] = 32'h1004;
      word[BLK_WEIGHT/4] = 32'h0101;
      for (int c = 0; c < CHANNELS; c++) begin
        word[BLK_CHANNEL/4+c] = 32'h4000_0000;
        word[BLK_THRESH/4+c]  = 32'h7_FFFF;
      end
    endfunction

    function lane_settings copy();
      lane_settings duplicate = new();
      duplicate.word = word;
      return duplicate;
    endfunction

    function int unsigned field(int offset, int shift, int width);
      return (word[offset/4] >> shift) & ((32'd1 << width) - 1);
    endfunction

    function void control(bit enable, bit double_mwd, bit reject, bit bypass);
      word[BLK_CTRL/4] = {26'd0, bypass, 2'b00, reject, double_mwd, enable};
    endfunction

    function void windows(int m1, int m2, int length, int gap);
      word[BLK_WINDOWS/4] = gap << 24 | length << 16 | m2 << 8 | m1;
    endfunction

    function void cft(int delay, int fraction, int walk_shift);
      word[BLK_CFT/4] = walk_shift << 16 | fraction << 8 | delay;
    endfunction

    function void holdoff(int value);
      word[BLK_HOLDOFF/4] = value;
    endfunction

    function void baseline(int value);
      word[BLK_BASELINE/4] = value;
    endfunction

    function void arrival(int value);
      word[BLK_ARRIVAL_THRESH/4] = value;
    endfunction

    function void stuck_limit(int value);
      word[BLK_STUCK_LIMIT/4] = value;
    endfunction

    function void channel(int c, int pedestal, int gain, int inv_tau1, int inv_tau2, int threshold);
      word[BLK_CHANNEL/4+c]  = gain << 16 | pedestal;
      word[BLK_INV_TAU1/4+c] = inv_tau1;
      word[BLK_INV_TAU2/4+c] = inv_tau2;
      word[BLK_THRESH/4+c]   = threshold & 'hF_FFFF;
    endfunction

    function void snapshot(int pre, int post, int prescale);
      word[BLK_CTRL/4] |= BLK_CTRL_SNAPSHOT;
      word[BLK_SNAPSHOT/4] = prescale << 16 | post << 8 | pre;
    endfunction

    function void threshold(int c, int value);
      word[BLK_THRESH/4+c] = value & 'hF_FFFF;
    endfunction

    function int span();
      return field(BLK_WINDOWS, 0, 6) +
          ((field(BLK_CTRL, 1, 1) != 0) ? field(BLK_WINDOWS, 8, 6) : 0);
    endfunction

    // Effective hold-off by the specification's formula, for placing pulses
    function int heff();
      int longest;
      longest = HOLDOFF_MIN;
      if (field(BLK_HOLDOFF, 0, 8) > longest) longest = field(BLK_HOLDOFF, 0, 8);
      if (field(BLK_WINDOWS, 24, 6) + field(BLK_WINDOWS, 16, 6) + 1 > longest) begin
        longest = field(BLK_WINDOWS, 24, 6) + field(BLK_WINDOWS, 16, 6) + 1;
      end
      if (span() + field(BLK_CFT, 0, 4) + 1 > longest) begin
        longest = span() + field(BLK_CFT, 0, 4) + 1;
      end
      return (longest > HOLDOFF_MAX) ? HOLDOFF_MAX : longest;
    endfunction

    // Settle instants with no pulse and 2^baseline good windows in a row
    function int settle();
      int length = field(BLK_WINDOWS, 16, 6);
      int windows = (1 << field(BLK_BASELINE, 0, 3)) + 1;
      return span() + length + field(BLK_CFT, 0, 4) + windows * length;
    endfunction

    function kgl_lane_cfg_t lane_cfg();
      kgl_lane_cfg_t cfg;
      cfg = '0;
      cfg.enable = field(BLK_CTRL, 0, 1) != 0;
      cfg.double_mwd = field(BLK_CTRL, 1, 1) != 0;
      cfg.pileup_reject = field(BLK_CTRL, 2, 1) != 0;
      cfg.snapshot_enable = field(BLK_CTRL, 3, 1) != 0;
      cfg.singles_enable = field(BLK_CTRL, 4, 1) != 0;
      cfg.table_bypass = field(BLK_CTRL, 5, 1) != 0;
      cfg.m1 = WINDOW_W'(field(BLK_WINDOWS, 0, 6));
      cfg.m2 = WINDOW_W'(field(BLK_WINDOWS, 8, 6));
      cfg.trap_length = WINDOW_W'(field(BLK_WINDOWS, 16, 6));
      cfg.gap = GAP_W'(field(BLK_WINDOWS, 24, 6));
      cfg.cft_delay = CFT_DELAY_W'(field(BLK_CFT, 0, 4));
      cfg.cft_fraction = CFT_FRACTION_W'(field(BLK_CFT, 8, 8));
      cfg.walk_shift = WALK_SHIFT_W'(field(BLK_CFT, 16, 5));
      cfg.holdoff = HOLDOFF_W'(field(BLK_HOLDOFF, 0, 8));
      cfg.baseline_log = BASELINE_LOG_W'(field(BLK_BASELINE, 0, 3));
      cfg.arrival_threshold = THRESHOLD_W'(field(BLK_ARRIVAL_THRESH, 0, 20));
      cfg.stuck_limit = STUCK_LIMIT_W'(field(BLK_STUCK_LIMIT, 0, 16));
      cfg.snap_pre = SNAP_LEN_W'(field(BLK_SNAPSHOT, 0, 6));
      cfg.snap_post = SNAP_LEN_W'(field(BLK_SNAPSHOT, 8, 6));
      cfg.snap_prescale = PRESCALE_W'(field(BLK_SNAPSHOT, 16, 8));
      for (int c = 0; c < CHANNELS; c++) begin
        cfg.channel[c].pedestal = MAX_SAMPLE_WIDTH'(field(BLK_CHANNEL + 4 * c, 0, 16));
        cfg.channel[c].gain = GAIN_W'(field(BLK_CHANNEL + 4 * c, 16, 16));
        cfg.channel[c].inv_tau1 = INV_TAU_W'(field(BLK_INV_TAU1 + 4 * c, 0, 16));
        cfg.channel[c].inv_tau2 = INV_TAU_W'(field(BLK_INV_TAU2 + 4 * c, 0, 16));
        cfg.channel[c].threshold = THRESHOLD_W'(field(BLK_THRESH + 4 * c, 0, 20));
      end
      return cfg;
    endfunction

    // Lane words only, so the model's admission and egress keep their reset values
    function void write_model(int model);
      int offsets[$];
      offsets = '{
          BLK_CTRL,
          BLK_WINDOWS,
          BLK_CFT,
          BLK_HOLDOFF,
          BLK_BASELINE,
          BLK_ARRIVAL_THRESH,
          BLK_STUCK_LIMIT,
          BLK_SNAPSHOT
      };
      for (int c = 0; c < CHANNELS; c++) begin
        offsets.push_back(BLK_CHANNEL + 4 * c);
        offsets.push_back(BLK_INV_TAU1 + 4 * c);
        offsets.push_back(BLK_INV_TAU2 + 4 * c);
        offsets.push_back(BLK_THRESH + 4 * c);
      end
      foreach (offsets[index]) begin
        kgl_dpi_config_write(model, BLOCK_BASE + offsets[index], int'(word[offsets[index]/4]));
      end
    endfunction

    // NAME VALUE lines for the double-precision chain
    function void write_registers(int file);
      $fdisplay(file, "BLK_CTRL 0x%08h", word[BLK_CTRL/4]);
      $fdisplay(file, "WINDOWS 0x%08h", word[BLK_WINDOWS/4]);
      $fdisplay(file, "CFT 0x%08h", word[BLK_CFT/4]);
      $fdisplay(file, "HOLDOFF 0x%08h", word[BLK_HOLDOFF/4]);
      $fdisplay(file, "BASELINE 0x%08h", word[BLK_BASELINE/4]);
      $fdisplay(file, "ARRIVAL_THRESH 0x%08h", word[BLK_ARRIVAL_THRESH/4]);
      for (int c = 0; c < CHANNELS; c++) begin
        $fdisplay(file, "CHANNEL_%0d 0x%08h", c, word[BLK_CHANNEL/4+c]);
        $fdisplay(file, "INV_TAU1_%0d 0x%08h", c, word[BLK_INV_TAU1/4+c]);
        $fdisplay(file, "INV_TAU2_%0d 0x%08h", c, word[BLK_INV_TAU2/4+c]);
        $fdisplay(file, "THRESH_%0d 0x%08h", c, word[BLK_THRESH/4+c]);
      end
    endfunction
  endclass

  class lane_env;
    virtual kgl_lane_tb_if bus;
    string top_name;
    int sample_width;
    int code_max;
    int model;
    int generator;
    int quiet_generator;
    bit quiet;
    int skew;
    int pedestal[CHANNELS];
    int full_scale;

    // Controller stand-in
    lane_settings active;
    lane_settings shadow;
    bit run_lane;
    bit run_request;
    bit run_value;
    bit commit_pending;
    int commit_pulses;
    int commit_waited;
    int commit_write_cycle;
    int quiet_until;
    bit lock_gap;
    bit apply_delay;
    bit release_pending;
    int sync_countdown;
    bit sync_sent;
    bit slot;
    int phase;
    int last_step_cycle;
    longint previous_count;
    int model_address[$];
    int model_data[$];
    bit walk_write;
    int walk_index;
    int walk_data;
    byte walk_table[WALK_ENTRIES];

    // Stimulus
    int cycle;
    int stimulus_cycle;
    int stimulus_valid;
    int stimulus_tag;
    real origin;
    stuck_window_t stuck_windows[$];
    tag_fault_t tag_faults[$];
    int slip_first;
    int slip_cycles;
    int skip_first;
    int skip_cycles;
    int forced_code[int];

    // Snapshot reader, standing in for the egress
    bit snapshots;
    bit snap_reading;
    bit snap_data_due;
    int snap_index;
    int snap_wait;
    int snap_compared;
    kgl_snap_desc_t snap_desc;
    bit snap_read;
    bit snap_pop;
    int snap_address;

    // Checks
    kgl_hit_t lane_hits[$];
    int lane_hit_cycle[$];
    int model_hit_cycle[$];
    int model_hits_seen;
    int model_hits_total;
    int last_model_flags;
    int flag_hits[3];
    int lane_count[COUNTERS];
    trace_entry_t lane_trace[$];
    trace_entry_t model_trace[$];
    int lane_applies[$];
    int model_applies[$];
    int previous_model_state;
    bit model_enabled;
    bit model_locked;
    int model_expected_tag;
    int model_post_previous;
    int model_instant;
    int model_open;
    int drain_first;
    int drain_clear_cycle;
    bit timed_drain;
    string case_name;
    bit verbose;
    int case_errors;
    int case_hits;
    int hit_errors;
    int total_errors;
    int total_hits;
    int cases_run;
    int cases_failed;
    int latency_low;
    int latency_high;

    // Records for the accuracy measurement
    int codes_file;
    int hits_file;
    int model_hits_file;
    int instant_codes[CHANNELS];
    int clear_instant;

    function new(virtual kgl_lane_tb_if bus, int sample_width, string top_name);
      this.bus = bus;
      this.sample_width = sample_width;
      this.top_name = top_name;
      code_max = (1 << sample_width) - 1;
      model = kgl_dpi_new(MODEL_BLOCKS, sample_width, MODEL_MERGE_DEPTH);
      generator = -1;
      quiet_generator = -1;
      codes_file = 0;
      hits_file = 0;
      model_hits_file = 0;
      latency_low = -1;
      latency_high = -1;
      active = new();
      shadow = new();
      lock_gap = 1'b1;
      if (model < 0) begin
        $display("FAIL %s: the C model did not start", top_name);
        $fatal(1);
      end
    endfunction

    function void error(string message);
      case_errors++;
      total_errors++;
      if (case_errors <= MAX_REPORTS) begin
        $display("MISMATCH %s: %s", case_name, message);
      end
    endfunction

    // End-of-case findings are few and always shown
    function void final_error(string message);
      case_errors++;
      total_errors++;
      $display("MISMATCH %s: %s", case_name, message);
    endfunction

    function int instant_now();
      return (stimulus_cycle - skew) / INSTANT_CYCLES;
    endfunction

    // Case set-up

    task automatic begin_case(string name, int seed, string preset, string options[$]);
      case_name = name;
      case_errors = 0;
      case_hits = 0;
      model_hits_total = 0;
      foreach (flag_hits[index]) flag_hits[index] = 0;
      cases_run++;
      snapshots = 1'b0;
      snap_compared = 0;
      skew = 0;
      quiet = 1'b0;
      stuck_windows.delete();
      tag_faults.delete();
      slip_first = -1;
      slip_cycles = 0;
      skip_first = -1;
      skip_cycles = 0;
      forced_code.delete();
      kgl_lp_clear();

      if (generator >= 0) kgl_wg_destroy(generator);
      if (quiet_generator >= 0) kgl_wg_destroy(quiet_generator);
      if (kgl_wg_set_preset(preset) != 0) error($sformatf("unknown preset %s", preset));
      void'(kgl_wg_set_seed(seed));
      void'(kgl_wg_set_blocks(GENERATOR_BLOCKS));
      void'(kgl_wg_set_width(sample_width));
      foreach (options[index]) begin
        if (kgl_wg_set_option(options[index]) != 0) begin
          error($sformatf("generator refused %s", options[index]));
        end
        if (options[index].substr(0, 6) == "skew.0=") begin
          skew = options[index].substr(7, options[index].len() - 1).atoi();
        end
      end
      generator = kgl_wg_create();

      // The twin draws the same noise and drift with no pulses, for quiet tails
      void'(kgl_wg_set_option("rate=0"));
      quiet_generator = kgl_wg_create();
      if (generator < 0 || quiet_generator < 0) begin
        $display("FAIL %s: generator set-up of %s", top_name, name);
        $fatal(1);
      end

      full_scale = code_max;
      for (int c = 0; c < CHANNELS; c++) begin
        pedestal[c] = kgl_wg_pedestal(generator, c);
        if (code_max - pedestal[c] < full_scale) full_scale = code_max - pedestal[c];
      end
      stimulus_cycle = 0;
      reset(1'b0);
    endtask

    // Asserts reset between edges and releases it at the next step
    task automatic reset(bit check_flush);
      kgl_lane_cfg_t reset_cfg;
      lane_settings  reset_values = new();
      reset_cfg = reset_values.lane_cfg();
      if (check_flush) flush_at_reset();
      bus.rst_n = 1'b0;
      repeat (RESET_CYCLES) begin
        @(negedge bus.clk);
        bus.lane_valid = 1'($urandom);
        bus.lane_tag = 2'($urandom);
        bus.lane_sample = MAX_SAMPLE_WIDTH'($urandom);
        bus.ctrl_lane_time_count = '0;
        bus.ctrl_lane_time_step = 1'b0;
        bus.ctrl_lane_run = 1'b0;
        bus.ctrl_lane_cfg = reset_cfg;
        bus.ctrl_lane_commit = 1'b0;
        bus.ctrl_lane_walk_write = 1'b0;
      end

      kgl_dpi_reset(model);
      active = new();
      shadow = new();
      run_lane = 1'b0;
      run_request = 1'b0;
      commit_pending = 1'b0;
      commit_pulses = 0;
      commit_waited = 0;
      commit_write_cycle = -1;
      quiet_until = 0;
      apply_delay = 1'b0;
      sync_countdown = 0;
      sync_sent = 1'b0;
      slot = 1'b0;
      phase = INSTANT_CYCLES - 1;
      previous_count = 0;
      model_address.delete();
      model_data.delete();
      walk_write = 1'b0;
      snap_reading = 1'b0;
      snap_data_due = 1'b0;
      snap_wait = 0;
      snap_read = 1'b0;
      snap_pop = 1'b0;
      lane_hits.delete();
      lane_hit_cycle.delete();
      model_hit_cycle.delete();
      model_hits_seen = 0;
      foreach (lane_count[index]) lane_count[index] = 0;
      lane_trace.delete();
      model_trace.delete();
      lane_applies.delete();
      model_applies.delete();
      previous_model_state = -1;
      model_enabled = 1'b0;
      model_locked = 1'b0;
      drain_clear_cycle = -1;
      timed_drain = 1'b0;
      clear_instant = -1;
      cycle = 0;
      release_pending = 1'b1;
    endtask

    // Hits the model made long before a reset must have left the lane by then
    function void flush_at_reset();
      match_hits();
      foreach (model_hit_cycle[index]) begin
        if (cycle - model_hit_cycle[index] > STALE_HIT_CYCLES) begin
          error($sformatf("model hit of cycle %0d still missing at reset", model_hit_cycle[index]));
        end
      end
    endfunction

    // One clock cycle: observe the lane, drive it, mirror the inputs into the model

    task automatic step();
      bit apply_now;
      bit commit;
      bit slipped;
      int source;
      int valid;
      int tag;
      int sample;
      int sync;
      bit time_step;
      longint count;

      @(negedge bus.clk);
      apply_now   = apply_delay;
      apply_delay = 1'b0;
      if (release_pending) begin
        bus.rst_n = 1'b1;
        release_pending = 1'b0;
      end else begin
        observe();
      end
      if (apply_now) active = shadow.copy();

      // lane input
      valid = 0;
      tag = 0;
      sample = 0;
      if (generator >= 0) begin
        // A slip holds the generators with valid low, which moves the lane's
        // tags and instants later by one cycle each
        slipped = slip_first >= 0 && stimulus_cycle >= slip_first &&
            stimulus_cycle < slip_first + slip_cycles;
        if (slipped) begin
          skew++;
        end else begin
          void'(kgl_wg_next_cycle(generator));
          void'(kgl_wg_next_cycle(quiet_generator));
        end

        // A skip drops samples of the generators, which moves the lane's tags
        // and instants earlier by one cycle each
        if (stimulus_cycle == skip_first) begin
          repeat (skip_cycles) begin
            void'(kgl_wg_next_cycle(generator));
            void'(kgl_wg_next_cycle(quiet_generator));
            skew--;
          end
        end
        source = quiet ? quiet_generator : generator;
        valid = slipped ? 0 : kgl_wg_lane_valid(source, LANE);
        tag = kgl_wg_lane_tag(source, LANE);
        sample = kgl_wg_lane_sample(source, LANE);
        if (valid != 0) sample = shape_sample(tag, sample);
        foreach (tag_faults[index]) begin
          if (tag_faults[index].cycle == stimulus_cycle) begin
            if (tag_faults[index].wrong_tag) tag = (tag + 1) % CHANNELS;
            else valid = 0;
            quiet_until = stimulus_cycle + 1 + tag_faults[index].quiet_cycles;
          end
        end
        if (stimulus_cycle < quiet_until && !(tag_fault_at(stimulus_cycle))) valid = 0;

        // a forced code replaces the sample whether or not it is valid
        if (forced_code.exists(stimulus_cycle)) sample = forced_code[stimulus_cycle];
        stimulus_cycle++;
      end
      stimulus_valid = valid;
      stimulus_tag = tag;

      // time base, which restarts its phase after a loaded sync
      count = kgl_dpi_count(model);
      time_step = count != previous_count || sync_sent;
      if (time_step) begin
        phase = 0;
        last_step_cycle = stimulus_cycle - 1;
      end else begin
        phase = (phase + 1) % INSTANT_CYCLES;
      end
      previous_count = count;

      // Like the controller, offer the commit from the first slot after the
      // COMMIT write and hold it until the acknowledge. The slot is the cycle
      // after a count step, also when a sync arrives in the step cycle itself.
      // Every count step has one, because this bench never sets a frame
      // period, but the step of a sync has none.
      commit = commit_pending && commit_write_cycle >= 0 &&
          (commit_pulses > 0 || (slot && cycle - 1 > commit_write_cycle));
      slot = time_step && !sync_sent;
      if (commit) commit_pulses++;
      if (commit_pending) begin
        commit_waited++;
        if (commit_waited == COMMIT_ACK_LIMIT) begin
          error($sformatf("commit not acknowledged after %0d cycles", commit_pulses));
        end
      end
      if (verbose && commit) $display("%s cycle %0d: commit pulse", case_name, cycle);
      sync = 0;
      if (sync_countdown > 0) begin
        sync_countdown--;
        sync = int'(sync_countdown == 0);
      end
      sync_sent = sync != 0;

      bus.lane_valid = valid != 0;
      bus.lane_tag = 2'(tag);
      bus.lane_sample = MAX_SAMPLE_WIDTH'(sample);
      bus.ctrl_lane_time_count = kgl_count_t'(count);
      bus.ctrl_lane_time_step = time_step;
      bus.ctrl_lane_run = run_lane;
      bus.ctrl_lane_snapshot_enable = snapshots;
      bus.egress_lane_snap_pop = snap_pop;
      bus.egress_lane_snap_read = snap_read;
      bus.egress_lane_snap_address = SNAP_ADDR_W'(snap_address);
      bus.ctrl_lane_cfg = active.lane_cfg();
      bus.ctrl_lane_commit = commit;
      bus.ctrl_lane_walk_write = walk_write;
      bus.ctrl_lane_walk_index = 5'(walk_index);
      bus.ctrl_lane_walk_data = WALK_W'(walk_data);
      walk_write = 1'b0;

      // writes that complete in this cycle take effect after it
      while (model_address.size() > 0) begin
        if (model_address[0] == REG_COMMIT) commit_write_cycle = cycle;
        if (kgl_dpi_apb_write(
                model, model_address.pop_front(), model_data.pop_front(), ALL_STROBES
            ) != 0) begin
          error("the model refused a register write");
        end
      end
      kgl_dpi_lane(model, LANE, valid, tag, sample);
      kgl_dpi_cycle(model, sync);
      if (run_request) begin
        run_request = 1'b0;
        run_lane = run_value;
      end
      note_model();
      cycle++;
    endtask

    // Adds directed pulses and faults to a generator sample
    function int shape_sample(int tag, int sample);
      int instant = instant_now();
      int value = sample + kgl_lp_level(instant, tag);
      foreach (stuck_windows[index]) begin
        if (stuck_windows[index].channel == tag && instant >= stuck_windows[index].first &&
            instant <= stuck_windows[index].last) begin
          value = stuck_windows[index].code;
        end
      end
      if (value < 0) value = 0;
      if (value > code_max) value = code_max;
      if (codes_file != 0) begin
        instant_codes[tag] = value;
        if (tag == CHANNELS - 1) begin
          $fdisplay(codes_file, "%0d %0d %0d %0d %0d", instant, instant_codes[0], instant_codes[1],
                    instant_codes[2], instant_codes[3]);
        end
      end
      return value;
    endfunction

    function void note_model();
      int hits = kgl_dpi_hit_count(model, LANE);
      int state = kgl_dpi_state(model, LANE);
      bit locked_before = model_locked;
      bit cleared = 1'b0;
      while (model_hits_seen < hits) begin
        model_hit_cycle.push_back(cycle);
        model_hits_seen++;
        model_hits_total++;
      end
      follow_model_lock(state);
      if (state != previous_model_state) begin
        if (!model_locked) add_model_run(state, unlocked_show_cycle(state), 1'b0);

        // a lane that locks on the tag 0 of the start step drains by the time base
        if (state == int'(BLOCK_DRAIN)) timed_drain = !(locked_before && model_locked);
        if (previous_model_state == int'(BLOCK_DRAIN)) begin
          model_applies.push_back(cycle);
          drain_clear_cycle = -1;

          // A lane that locked again inside a drain by the time base is cleared
          // at the last step, which meets the next sample, so it is unlocked
          // until a tag 0 from that cycle on
          if (timed_drain && model_locked) begin
            model_locked = 1'b0;
            cleared = 1'b1;
            add_model_run(int'(BLOCK_UNLOCKED), cycle + 1 + SHOW_LOCK_LOSS, 1'b0);
          end
          timed_drain = 1'b0;
        end

        // Valid is held low for a while after the model unlocks, so both sides lock
        // on the same tag-0 sample. The lock without a gap has a case of its own,
        // and a lane cleared by the apply goes on with its own tags.
        if (lock_gap && state == int'(BLOCK_UNLOCKED) && !cleared) begin
          quiet_until = stimulus_cycle + LOCK_GAP_CYCLES;
        end
        if (verbose) begin
          $display("%s cycle %0d: model state %s, count %0d, tag %0d", case_name, cycle,
                   state_name(state), kgl_dpi_count(model), stimulus_tag);
        end

        // a lock clears at its tag-0 sample, an apply after the last drain instant
        if (state == int'(BLOCK_SETTLE)) begin
          clear_instant = instant_now() + ((stimulus_valid != 0 && stimulus_tag == 0) ? 0 : 1);
        end
      end
      previous_model_state = state;
    endfunction

    // The model's lane lock, followed from the stimulus by the rules of the lane
    // input. Only the model's state after each cycle is visible, and that is
    // the state of the next instant except where busy ends or a drain starts.
    function void follow_model_lock(int state);
      bit was_locked = model_locked;
      bit in_drain;
      bit relock = 1'b0;
      if (model_locked) begin
        if (stimulus_valid == 0 || stimulus_tag != model_expected_tag) begin
          // The clear of a drain by instants comes before the lock check, so a
          // lane it meets inside an instant locks again on a valid tag 0
          model_locked = 1'b0;
          relock = stimulus_valid != 0 && stimulus_tag == 0 && state == int'(BLOCK_SETTLE);
        end else if (!timed_drain && state == int'(BLOCK_UNLOCKED)) begin
          // the clear of a drain by instants met this lane inside an instant
          model_locked = 1'b0;
        end else begin
          model_expected_tag = (stimulus_tag + 1) % CHANNELS;
          // the last step of a drain by the time base can come right after this
          // instant and leave the model unlocked
          if (stimulus_tag == CHANNELS - 1) begin
            model_instant_state((timed_drain && state == int'(BLOCK_UNLOCKED)) ?
                                    int'(BLOCK_DRAIN) : state);
          end
        end
      end else begin
        relock = model_enabled && stimulus_valid != 0 && stimulus_tag == 0;
      end
      if (relock) begin
        // A lock on the sample that met the apply or the clear leaves the lane
        // never unlocked
        if (model_trace.size() > 0 && model_trace[$].state == int'(BLOCK_UNLOCKED) &&
            model_trace[$].cycle == cycle + SHOW_LOCK_LOSS) begin
          void'(model_trace.pop_back());
        end
        model_locked = 1'b1;
        model_expected_tag = 1;
        model_post_previous = -1;
        model_instant = 0;
      end
      if (was_locked && !model_locked) begin
        // An instant that the loss abandons shows no state of its own, so a hit
        // lost inside a + Heff shows busy up to the loss
        // A drain by instants from D that loses its lock before its apply in
        // t0(D) + 126 shows drain up to the apply, and unlocked once its clear
        // meets channel 0 of instant D + 32 and finds no lock. A sample of the
        // apply cycle or later comes after the apply. A drain by the time base
        // that locked again keeps its apply step. A lane that locked again
        // inside the drain can be out of phase with D, so a second loss keeps
        // D from the first.
        in_drain = !timed_drain && previous_model_state == int'(BLOCK_DRAIN) &&
            model_trace.size() > 0 && model_trace[$].state == int'(BLOCK_DRAIN);
        if (in_drain) begin
          if (drain_clear_cycle < 0) begin
            drain_first = cycle - model_expected_tag - INSTANT_CYCLES * model_trace[$].instants;
          end
          in_drain = cycle < drain_first + DRAIN_INSTANTS * INSTANT_CYCLES - 2;
          if (in_drain) drain_clear_cycle = drain_first + DRAIN_INSTANTS * INSTANT_CYCLES;
        end
        if (!in_drain) add_model_run(state, cycle + SHOW_LOCK_LOSS, 1'b0);
      end
      if (state == int'(BLOCK_DISABLED)) begin
        model_enabled = 1'b0;
        model_locked  = 1'b0;
      end else if (state != int'(BLOCK_DRAIN)) begin
        model_enabled = 1'b1;
      end
    endfunction

    // State of one instant by the specification: busy from a + 1 to a + Heff - 1,
    // and a drain from its first instant
    function void model_instant_state(int post);
      int shown;
      int first_sample = cycle - (CHANNELS - 1);
      int heff = kgl_dpi_heff(model, LANE);
      bit ends = model_post_previous == int'(BLOCK_BUSY) && model_instant == model_open + heff;
      if (model_post_previous < 0) begin
        // a relock inside a drain by instants whose first instant is its last
        shown = (previous_model_state == int'(BLOCK_DRAIN) && post == int'(BLOCK_SETTLE)) ?
            int'(BLOCK_DRAIN) : post;
      end
      else if (post == int'(BLOCK_DRAIN) && model_post_previous != int'(BLOCK_DRAIN)) begin
        shown = post;
      end else if (ends) shown = int'(BLOCK_IDLE);
      else shown = model_post_previous;
      if (post == int'(BLOCK_BUSY) && (model_post_previous != int'(BLOCK_BUSY) || ends)) begin
        model_open = model_instant;
      end
      if (model_trace.size() > 0 && model_trace[$].state != shown) begin
        add_model_run(shown, first_sample + show_delay(model_trace[$].state, shown), 1'b1);
      end else begin
        add_model_run(shown, 0, 1'b1);
      end
      model_post_previous = post;
      model_instant++;
    endfunction

    function int show_delay(int from, int to);
      if (to == int'(BLOCK_BUSY) || from == int'(BLOCK_BUSY)) return SHOW_BUSY_CHANGE;
      if (from == int'(BLOCK_SETTLE) && to == int'(BLOCK_IDLE)) return SHOW_SETTLE_END;
      if (to == int'(BLOCK_DRAIN) || to == int'(BLOCK_SETTLE)) return SHOW_DRAIN_SETTLE;
      error($sformatf("no display delay for %s to %s", state_name(from), state_name(to)));
      return 0;
    endfunction

    // A drain by the time base starts in the cycle its first count shows, and the
    // apply at its end meets the sample of the next cycle
    function int unlocked_show_cycle(int state);
      if (state == int'(BLOCK_DRAIN)) return cycle + INSTANT_CYCLES + SHOW_TIME_DRAIN;
      if (drain_clear_cycle >= 0) return drain_clear_cycle + SHOW_LOCK_LOSS;
      if (previous_model_state == int'(BLOCK_DRAIN)) return cycle + 1 + SHOW_LOCK_LOSS;
      return cycle + SHOW_LOCK_LOSS;
    endfunction

    function void add_model_run(int state, int show, bit instant);
      if (model_trace.size() > 0 && model_trace[$].state == state) begin
        if (instant) model_trace[$].instants++;
        return;
      end
      model_trace.push_back('{state: state, cycle: show, instants: instant ? 1 : 0});
    endfunction

    function void observe();
      kgl_lane_events_t events;
      int state;
      events = bus.lane_ctrl_events;
      lane_count[COUNT_PILEUP] += int'(events.pileup);
      lane_count[COUNT_DRAIN_LOSS] += int'(events.drain_loss);
      lane_count[COUNT_NO_TIME] += int'(events.no_time);
      lane_count[COUNT_DEAD_TIME] += int'(events.dead_time);
      lane_count[COUNT_TAG_ERRORS] += int'(events.tag_error);
      lane_count[COUNT_OVERRANGE] += int'(events.overrange);
      lane_count[COUNT_STUCK_EVENTS] += int'(events.stuck_event);
      lane_count[COUNT_SNAPSHOT_DROP] += int'(events.snapshot_drop);

      if (bus.lane_build_hit_valid) begin
        lane_hits.push_back(bus.lane_build_hit);
        lane_hit_cycle.push_back(cycle);
      end
      if (verbose && (bus.lane_ctrl_commit_ack || bus.lane_ctrl_apply)) begin
        $display("%s cycle %0d: lane%s%s, state %s", case_name, cycle,
                 bus.lane_ctrl_commit_ack ? " commit ack" : "",
                 bus.lane_ctrl_apply ? " apply" : "", bus.lane_ctrl_state.name());
      end
      if (bus.lane_ctrl_commit_ack) begin
        if (!commit_pending) begin
          error($sformatf("commit acknowledged in cycle %0d with none pending", cycle));
        end
        commit_pending = 1'b0;
      end
      if (bus.lane_ctrl_apply) begin
        apply_delay = 1'b1;
        lane_applies.push_back(cycle);
      end

      read_snapshot();
      next_snapshot_read();
      state = int'(bus.lane_ctrl_state);
      if (lane_trace.size() == 0 || lane_trace[$].state != state) begin
        lane_trace.push_back('{state: state, cycle: cycle, instants: 0});
        if (verbose) $display("%s cycle %0d: lane state %s", case_name, cycle, state_name(state));
      end
      match_hits();
    endfunction

    // Reads each snapshot the lane offers word by word, one read per cycle with
    // the data in the next, and pops it with the last read as the egress does
    function void read_snapshot();
      longint expected;
      int words;
      snap_read = 1'b0;
      snap_pop  = 1'b0;
      if (snap_data_due) begin
        expected = kgl_dpi_expect_beat(model, CLASS_SNAPSHOT, LANE, snap_index);
        if (longint'(bus.lane_egress_snap_data) != expected) begin
          error($sformatf(
                "snapshot word %0d, lane/model %h/%h",
                snap_index - 1,
                bus.lane_egress_snap_data,
                expected
                ));
        end
        snap_data_due = 1'b0;
        if (!snap_reading) begin
          kgl_dpi_expect_pop(model, CLASS_SNAPSHOT, LANE);
          snap_compared++;
        end
      end
      if (snap_wait > 0) snap_wait--;
      if (!snapshots || snap_reading || snap_wait > 0 || !bus.lane_egress_snap_valid) return;

      snap_desc = bus.lane_egress_snap_desc;
      if (kgl_dpi_expect_count(model, CLASS_SNAPSHOT, LANE) == 0) begin
        error($sformatf("lane snapshot of %0d has no model snapshot", snap_desc.trigger_count));
        snap_wait = SNAP_POP_WAIT;
        snap_pop  = 1'b1;
        return;
      end
      expected = kgl_dpi_expect_beat(model, CLASS_SNAPSHOT, LANE, 0);
      words = kgl_dpi_expect_length(model, CLASS_SNAPSHOT, LANE) - 1;
      if (int'(snap_desc.length) != words || int'(snap_desc.pre) != int'(expected[46:41]) ||
          snap_desc.trigger_count != expected[39:0]) begin
        error($sformatf(
              "snapshot of %0d words, pre %0d, time %0d, model header %h",
              snap_desc.length,
              snap_desc.pre,
              snap_desc.trigger_count,
              expected
              ));
      end
      snap_reading = 1'b1;
      snap_index   = 0;
    endfunction

    // Drives the read of the next word of the snapshot being read
    function void next_snapshot_read();
      if (!snap_reading) return;
      snap_read = 1'b1;
      snap_address = (int'(snap_desc.address) + snap_index) % SNAP_BUFFER_WORDS;
      snap_index++;
      snap_data_due = 1'b1;
      if (snap_index >= int'(snap_desc.length)) begin
        snap_pop = 1'b1;
        snap_reading = 1'b0;
        snap_wait = SNAP_POP_WAIT;
      end
    endfunction

    // Hits pair up by time, so one missing or extra hit is reported once
    function void match_hits();
      longint distance;
      while (lane_hits.size() > 0 && model_hits_seen > 0) begin
        distance = time_distance(lane_hits[0].time_stamp, kgl_dpi_hit_time(model, LANE));
        if (distance > MATCH_WINDOW) begin
          hit_errors++;
          error($sformatf(
                "model hit (arrival %0d, time %0d) missing from the lane",
                kgl_dpi_hit_arrival(
                    model, LANE
                ),
                kgl_dpi_hit_time(
                    model, LANE
                )
                ));
          drop_model_hit();
        end else if (distance < -MATCH_WINDOW) begin
          hit_errors++;
          error($sformatf(
                "lane hit (time %0d, cycle %0d) has no model hit",
                lane_hits[0].time_stamp,
                lane_hit_cycle[0]
                ));
          void'(lane_hits.pop_front());
          void'(lane_hit_cycle.pop_front());
        end else begin
          compare_hit(lane_hits.pop_front(), lane_hit_cycle.pop_front());
        end
      end
    endfunction

    function longint time_distance(kgl_time_t lane_time, longint model_time);
      kgl_time_t difference = lane_time - kgl_time_t'(model_time);
      return longint'($signed(difference));
    endfunction

    function void drop_model_hit();
      kgl_dpi_hit_pop(model, LANE);
      void'(model_hit_cycle.pop_front());
      model_hits_seen--;
    endfunction

    function void compare_hit(kgl_hit_t hit, int at);
      string difference = "";
      longint expected_time = kgl_dpi_hit_time(model, LANE);
      longint arrival = kgl_dpi_hit_arrival(model, LANE);
      int expected_channel = kgl_dpi_hit_timing_channel(model, LANE);
      int expected_qualified = kgl_dpi_hit_qualified(model, LANE);
      int expected_flags = kgl_dpi_hit_flags(model, LANE);
      int latency = at - model_hit_cycle[0];
      longint energy_sum = 0;
      longint expected_energy_sum = 0;
      int energy;
      int expected_energy;

      if (longint'(hit.time_stamp) != expected_time) begin
        difference = {difference, $sformatf(" time %0d/%0d", hit.time_stamp, expected_time)};
      end
      for (int c = 0; c < CHANNELS; c++) begin
        energy = int'($signed(hit.energy[c]));
        expected_energy = kgl_dpi_hit_energy(model, LANE, c);
        energy_sum += longint'(energy);
        expected_energy_sum += longint'(expected_energy);
        if (energy != expected_energy) begin
          difference = {difference, $sformatf(" E%0d %0d/%0d", c, energy, expected_energy)};
        end
      end
      if (int'(hit.timing_channel) != expected_channel) begin
        difference = {
          difference, $sformatf(" channel %0d/%0d", hit.timing_channel, expected_channel)
        };
      end
      if (int'(hit.qualified) != expected_qualified) begin
        difference = {
          difference, $sformatf(" qualified %b/%b", hit.qualified, 4'(expected_qualified))
        };
      end
      if (int'(4'(hit.flags)) != expected_flags) begin
        difference = {difference, $sformatf(" flags %b/%b", 4'(hit.flags), 4'(expected_flags))};
      end
      if (difference != "") begin
        hit_errors++;
        error($sformatf(
              "hit %0d (arrival %0d) differs, lane/model:%s", case_hits, arrival, difference));
      end

      if (hits_file != 0) begin
        $fdisplay(hits_file, "%0d %0d %0d %0d %0d", LANE, hit.timing_channel, arrival,
                  hit.time_stamp, energy_sum);
      end
      if (model_hits_file != 0) begin
        $fdisplay(model_hits_file, "%0d %0d %0d %0d %0d", LANE, expected_channel, arrival,
                  expected_time, expected_energy_sum);
      end
      if (latency_low < 0 || latency < latency_low) latency_low = latency;
      if (latency > latency_high) latency_high = latency;
      last_model_flags = expected_flags;
      foreach (flag_hits[index]) flag_hits[index] += (expected_flags >> index) & 1;
      case_hits++;
      total_hits++;
      drop_model_hit();
    endfunction

    // Controller actions

    task automatic run_cycles(int count);
      repeat (count) step();
    endtask

    task automatic run_instants(int count);
      run_cycles(count * INSTANT_CYCLES);
    endtask

    task automatic run_until(int instant);
      while (instant_now() < instant) step();
    endtask

    function void request_run(bit value);
      model_address.push_back(REG_CTRL);
      model_data.push_back(int'(value) | (snapshots ? CTRL_SNAPSHOT : 0));
      run_request = 1'b1;
      run_value   = value;
    endfunction

    // The COMMIT write completes in the next cycle, on both sides
    function void request_commit();
      commit_pending = 1'b1;
      commit_pulses = 0;
      commit_waited = 0;
      commit_write_cycle = -1;
      model_address.push_back(REG_COMMIT);
      model_data.push_back(1);
    endfunction

    function bit tag_fault_at(int at);
      foreach (tag_faults[index]) begin
        if (tag_faults[index].cycle == at) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Loads the time base while the run bit is clear and the block idle
    task automatic load_time(longint value);
      model_address.push_back(REG_SYNC_VALUE_LO);
      model_data.push_back(int'(value[31:0]));
      model_address.push_back(REG_SYNC_VALUE_HI);
      model_data.push_back(int'(value[47:32]));
      sync_countdown = 2;
      run_cycles(INSTANT_CYCLES);
      if (kgl_dpi_count(model) < value) error("the model did not accept the sync");
    endtask

    // Time base steps in the stimulus cycles after and up to last, for a run
    // without a sync since the last step
    function int steps_within(int after, int last);
      int first = last_step_cycle % INSTANT_CYCLES;
      if (after >= last) return 0;
      return (last - first) / INSTANT_CYCLES - (after - first) / INSTANT_CYCLES;
    endfunction

    // Channel 0 of the instant that decides a commit written in the last step
    function int decide_cycle();
      int write = stimulus_cycle - 1;
      return deciding_cycle(write + 1 + cycle_offset(last_step_cycle - write - 1));
    endfunction

    // Channel 0 of the first instant whose channel 3 comes 3 or more cycles
    // after the start step
    function int deciding_cycle(int start);
      return start + cycle_offset(skew - start);
    endfunction

    function int cycle_offset(int difference);
      return ((difference % INSTANT_CYCLES) + INSTANT_CYCLES) % INSTANT_CYCLES;
    endfunction

    // Steps until the model has decided a commit for a locked block and
    // returns the stimulus cycle of channel 0 of the deciding instant
    task automatic wait_drain(output int first_cycle);
      wait_instant_state(BLOCK_DRAIN, first_cycle);
    endtask

    // Steps until an instant of the locked model's block ends in the given
    // state and returns the stimulus cycle of its channel 0
    task automatic wait_instant_state(kgl_block_state_e wanted, output int first_cycle);
      first_cycle = -1;
      for (int waited = 0; waited < COMMIT_ACK_LIMIT; waited++) begin
        step();
        if (kgl_dpi_state(model, LANE) == int'(wanted)) begin
          if (stimulus_tag != CHANNELS - 1)
            error($sformatf("the model is %s off channel 3", wanted.name()));
          first_cycle = stimulus_cycle - INSTANT_CYCLES;
          return;
        end
      end
      error($sformatf("the model's block never became %s", wanted.name()));
    endtask

    // Sends a sync in the given phase of the next instant, which loads K + 1
    // with K the count from that instant's step. A commit, if given, is written
    // in that step. Returns K and the cycle of the first step after the sync.
    task automatic sync_next_count(int sync_phase, lane_settings settings, output longint count,
                                   output int start);
      while (phase != INSTANT_CYCLES - 2) step();
      count = kgl_dpi_count(model) + 1;
      model_address.push_back(REG_SYNC_VALUE_LO);
      model_data.push_back(int'(count + 1));
      model_address.push_back(REG_SYNC_VALUE_HI);
      model_data.push_back(int'((count + 1) >> 32));
      step();

      start = stimulus_cycle + sync_phase + INSTANT_CYCLES + 1;
      if (settings != null) begin
        write_shadow(settings);
        request_commit();
      end
      sync_countdown = sync_phase + 1;
      run_cycles(sync_phase + 1);
      if (kgl_dpi_count(model) != count + 1) error("the model did not accept the sync");
    endtask

    // Steps until the model would accept a sync, which needs STATUS.IDLE: no
    // open hit and an empty back end
    task automatic wait_sync_ready();
      int status = 0;
      for (int waited = 0; waited < SYNC_READY_LIMIT; waited++) begin
        void'(kgl_dpi_apb_read(model, REG_STATUS, status));
        if ((status & STATUS_IDLE) != 0) return;
        step();
      end
      error("the model never became idle for a sync");
    endtask

    // Steps until the model's block leaves a drain it has entered
    task automatic wait_apply();
      bit drained = 1'b0;
      for (int waited = 0; waited < SETTLE_LIMIT_CYCLES; waited++) begin
        step();
        if (kgl_dpi_state(model, LANE) == int'(BLOCK_DRAIN)) drained = 1'b1;
        else if (drained) return;
      end
      error("the model applied no commit");
    endtask

    task automatic write_shadow(lane_settings settings);
      shadow = settings.copy();
      shadow.write_model(model);
    endtask

    task automatic commit(lane_settings settings);
      write_shadow(settings);
      request_commit();
      step();
    endtask

    // The lane acknowledges a commit some instants before the model decides it,
    // so the model's pending bit must be clear as well
    task automatic wait_idle();
      wait_state(BLOCK_IDLE);
    endtask

    task automatic wait_state(kgl_block_state_e wanted);
      int idle_cycles = 0;
      int pending;
      int state;
      for (int waited = 0; waited < SETTLE_LIMIT_CYCLES; waited++) begin
        void'(kgl_dpi_apb_read(model, REG_COMMIT, pending));
        state = kgl_dpi_state(model, LANE);
        if (state == int'(wanted) && !commit_pending && pending == 0 &&
            bus.lane_ctrl_state == wanted) begin
          idle_cycles++;
          if (idle_cycles == 2) return;
        end else begin
          idle_cycles = 0;
        end
        step();
      end
      error($sformatf(
            "block not %s after %0d cycles (lane %s, model %0d)",
            wanted.name(),
            SETTLE_LIMIT_CYCLES,
            bus.lane_ctrl_state.name(),
            kgl_dpi_state(
                model, LANE
            )
            ));
    endtask

    task automatic enable(lane_settings settings);
      request_run(1'b1);
      step();
      commit(settings);
      wait_idle();
    endtask

    // Random walk entries, then the enabling commit
    task automatic start(lane_settings settings);
      load_walk(1'b1);
      enable(settings);
    endtask

    task automatic load_walk(bit random_entries);
      int read_value;
      for (int index = 0; index < WALK_ENTRIES; index++) begin
        walk_table[index] = random_entries ? byte'($urandom) : 8'sd0;
        kgl_dpi_table_write(model, TABLE_WALK_ID, LANE, index, int'(walk_table[index]) & 'hFF);
        walk_write = 1'b1;
        walk_index = index;
        walk_data  = int'(walk_table[index]);
        step();
      end
      for (int index = 0; index < WALK_ENTRIES; index++) begin
        walk_index = index;
        run_cycles(WALK_READ_WAIT);
        read_value = int'(bus.lane_ctrl_walk_data);
        if (read_value != (int'(walk_table[index]) & 'hFF)) begin
          error($sformatf(
                "walk entry %0d reads 0x%02h, written 0x%02h", index, read_value, walk_table[index]
                ));
        end
      end
    endtask

    // Stimulus placement, in instants from the origin

    function void set_origin();
      origin = real'(instant_now() + ORIGIN_MARGIN);
    endfunction

    function void pulse(real offset, real fraction, real x, real y);
      if (kgl_lp_add(origin + offset + PULSE_PHASE, fraction * real'(full_scale), x, y) != 0) begin
        error("directed pulse list is full");
      end
    endfunction

    function void stuck(int channel, int first, int last, int code);
      stuck_windows.push_back('{channel: channel, first: int'(origin) + first,
                              last: int'(origin) + last, code: code});
    endfunction

    // slot 0 to 3 is the cycle within the instant, that is the tag the lane expects
    function void slip(int first, int cycles);
      slip_first  = first;
      slip_cycles = cycles;
    endfunction

    // the lane's samples move earlier from that cycle on
    function void skip(int first, int cycles);
      skip_first  = first;
      skip_cycles = cycles;
    endfunction

    function void tag_fault(int instant, int slot, bit wrong_tag, int quiet_cycles);
      tag_faults.push_back('{cycle: (int'(origin) + instant) * INSTANT_CYCLES + skew + slot,
                           wrong_tag: wrong_tag, quiet_cycles: quiet_cycles});
    endfunction

    function lane_settings base_settings();
      lane_settings settings = new();
      settings.control(1'b1, 1'b0, 1'b0, 1'b0);
      settings.windows(32, 8, 16, 4);
      settings.cft(2, DEFAULT_FRACTION, sample_width);
      settings.holdoff(0);
      settings.baseline(3);
      settings.arrival(DEFAULT_ARRIVAL);
      for (int c = 0; c < CHANNELS; c++) begin
        settings.channel(c, pedestal[c], UNITY_GAIN, INV_TAU_MATCHED, 0, DEFAULT_THRESHOLD);
      end
      return settings;
    endfunction

    // End of a case: quiet tail, then everything must agree

    task automatic finish_case();
      quiet = 1'b1;
      run_instants(TAIL_INSTANTS);
      for (int waited = 0; waited < CATCH_UP_CYCLES; waited++) begin
        if (model_hits_seen == 0 && lane_hits.size() == 0 && bus.lane_ctrl_idle) break;
        step();
      end
      check_final();
      report_case();
    endtask

    function void check_final();
      int status;
      int expected;
      int unread;
      while (model_hits_seen > 0) begin
        hit_errors++;
        final_error($sformatf(
                    "model hit (arrival %0d, time %0d) never left the lane",
                    kgl_dpi_hit_arrival(
                        model, LANE
                    ),
                    kgl_dpi_hit_time(
                        model, LANE
                    )
                    ));
        drop_model_hit();
      end
      foreach (lane_hits[index]) begin
        hit_errors++;
        final_error($sformatf(
                    "lane hit (time %0d) in cycle %0d has no model hit",
                    lane_hits[index].time_stamp,
                    lane_hit_cycle[index]
                    ));
      end
      lane_hits.delete();
      lane_hit_cycle.delete();

      for (int counter = 0; counter < COUNTERS; counter++) begin
        expected = kgl_dpi_counter(model, LANE, counter_offset(counter_e'(counter)));
        if (lane_count[counter] != expected) begin
          final_error(
              $sformatf(
              "%s: lane %0d, model %0d", counter_name(counter), lane_count[counter], expected));
        end
      end

      void'(kgl_dpi_apb_read(model, BLOCK_BASE + BLK_STATUS, status));
      if (int'(bus.lane_ctrl_state) != (status & 'h7)) begin
        final_error($sformatf("state %s, model %0d", bus.lane_ctrl_state.name(), status & 'h7));
      end
      if (int'(bus.lane_ctrl_stuck) != ((status >> 4) & 'hF)) begin
        final_error($sformatf("stuck channels %b, model %b", bus.lane_ctrl_stuck, 4'(status >> 4)));
      end
      if (bus.lane_ctrl_baseline_valid != status[9]) begin
        final_error($sformatf("baseline valid %b, model %b", bus.lane_ctrl_baseline_valid, status[9]
                    ));
      end
      if (!bus.lane_ctrl_idle) final_error("lane not idle at the end");
      unread = kgl_dpi_expect_count(model, CLASS_SNAPSHOT, LANE);
      if (unread != 0) final_error($sformatf("%0d model snapshots never shown", unread));
      if (snapshots && (bus.lane_egress_snap_valid || snap_reading)) begin
        final_error("lane snapshot left unread");
      end
      compare_traces();
      compare_applies();
    endfunction

    // The cycle of the apply pulse is the lane's own timing, and its instant is
    // checked by the state trace
    function void compare_applies();
      if (lane_applies.size() != model_applies.size()) begin
        final_error(
            $sformatf(
            "%0d applies on the lane, %0d in the model", lane_applies.size(), model_applies.size()
            ));
      end
    endfunction

    // The states must come in the same order, and each one must show in the cycle
    // the model gives for it. The first entry is the state out of reset.
    function void compare_traces();
      int first_difference = -1;
      int length = lane_trace.size();
      if (model_trace.size() < length) length = model_trace.size();
      for (int index = 0; index < length && first_difference < 0; index++) begin
        if (lane_trace[index].state != model_trace[index].state ||
            (index > 0 && lane_trace[index].cycle != model_trace[index].cycle)) begin
          first_difference = index;
        end
      end
      if (first_difference < 0 && lane_trace.size() != model_trace.size()) begin
        first_difference = length;
      end
      if (first_difference >= 0) begin
        final_error($sformatf(
                    "state trace differs from entry %0d:\n  lane  %s\n  model %s",
                    first_difference,
                    trace_text(
                        lane_trace, first_difference, 1'b0
                    ),
                    trace_text(
                        model_trace, first_difference, 1'b1
                    )
                    ));
      end
    endfunction

    function string trace_text(trace_entry_t trace[$], int around, bit counted);
      string text = "";
      int first = (around > 4) ? around - 4 : 0;
      for (
          int index = first; index < trace.size() && index < first + TRACE_LISTING / 2; index++
      ) begin
        text = {text, $sformatf(" %s@%0d", state_name(trace[index].state), trace[index].cycle)};
        if (counted && trace[index].instants > 0) begin
          text = {text, $sformatf("x%0d", trace[index].instants)};
        end
      end
      return text;
    endfunction

    function void report_case();
      string counts = "";
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (lane_count[counter] != 0) begin
          counts = {counts, $sformatf(" %s=%0d", counter_name(counter), lane_count[counter])};
        end
      end
      if (case_errors != 0) cases_failed++;
      $display("case %-24s %5d hits%s: %s", case_name, case_hits, counts,
               (case_errors == 0) ? "ok" : $sformatf("%0d mismatches", case_errors));
    endfunction

    // The intended situation must appear in the model, or the case tests nothing
    function void expect_model(string what, int observed, int expected);
      if (observed != expected) begin
        error($sformatf(
              "case set-up: model %s is %0d, the specification gives %0d", what, observed, expected
              ));
      end
    endfunction

    function int model_count(counter_e counter);
      return kgl_dpi_counter(model, LANE, counter_offset(counter));
    endfunction

    function bit passed();
      return total_errors == 0 && cases_run > 0;
    endfunction
  endclass

endpackage
