// Lane testbench: one kgl_lane against the C model, directed cases and random runs
module tb_kgl_lane #(
    parameter int unsigned SAMPLE_WIDTH = 14,
    parameter string TOP_NAME = "tb_kgl_lane",
    parameter string SUITE = "directed"
);
  import kgl_pkg::*;
  import kgl_lane_tb_pkg::*;

  localparam real HALF_PERIOD_NS = 1.111;
  localparam real RESET_EDGE_NS = 0.2;
  localparam longint CYCLE_LIMIT = 64'd30_000_000;

  // Generator seeds of the directed cases
  localparam int SEED_SWEEP = 11;
  localparam int SEED_WINDOWS = 21;
  localparam int SEED_DRIFT = 31;
  localparam int SEED_PILEUP = 41;
  localparam int SEED_PAIRS = 51;
  localparam int SEED_FAULTS = 61;
  localparam int SEED_CHANGE = 71;
  localparam int SEED_RESET = 81;
  localparam int SEED_WRAP = 91;
  localparam int SEED_FLAGS = 101;

  // Run lengths in instants
  localparam int SWEEP_PULSES = 19;
  localparam int SWEEP_SPACING = 400;
  localparam int SWEEP_FIRST = 200;
  localparam int WINDOW_INSTANTS = 8000;
  localparam int DRIFT_INSTANTS = 30000;
  localparam int POISSON_INSTANTS = 6000;
  localparam int PAIR_SPACING = 400;
  localparam int RANDOM_INSTANTS = 100000;

  // Pulse sizes as fractions of full scale
  localparam real SMALL = 0.3;
  localparam real LARGE = 0.5;
  localparam real BELOW_THRESHOLD = 0.025;
  localparam int NO_TIME_THRESHOLD = 150;
  localparam longint WRAP_MARGIN = 2500;
  localparam int STUCK_LIMIT = 12;
  localparam int RUN_EDGE_INSTANTS = 3;
  localparam int RATIOS = 3;
  localparam int CLOSEST_PAIR = 4;
  localparam int PAIR_PHASES = 4;
  localparam int STUCK_RUNS = 5;
  localparam int OVERRANGE_RUNS = 5;
  localparam int RESET_ROUNDS = 3;
  localparam real OVERRANGE_DIP = -0.5;
  localparam real SATURATING = 1.5;

  // Instants of a drain, counted from its first one, in which the lock is lost
  localparam int DRAIN_LOSS_POINTS[6] = '{0, 1, 16, 26, 27, 31};
  localparam int RELOCK_IN_DRAIN = 2;
  localparam int LOCK_GAP_INSTANTS = 8;
  localparam int EARLY_LOSS_LAST = 3;
  localparam int EARLY_RELOCK_LAST = 6;
  localparam int DRAIN_SYNC_INSTANTS = 10;
  localparam int RELOCK_INSTANTS = 3;
  localparam int STUCK_LIMIT_MAX = 65535;
  localparam int STUCK_HOLD_INSTANTS = 66000;
  localparam int SNAPSHOT_PULSES = 4;

  // Drain instants, counted from its first, that get a pulse
  localparam int APPLY_PULSES = 4;
  localparam int APPLY_PULSE_INSTANTS[APPLY_PULSES] = '{28, 30, 31, 32};

  // Relocked drains by the time base and a second pending commit. A directed
  // pulse placed at instant k arrives at k + 1.
  localparam int ARRIVAL_LAG = 1;
  localparam int RUN_CLEAR_INSTANT = 4;
  localparam int RUN_CLEAR_SHORTEST = 4;
  localparam int APPLY_ROUNDS = 4;
  localparam int APPLY_PULSE_BEFORE = 1;
  localparam int APPLY_LATE_RELOCK = 2;
  localparam int APPLY_INVALID = 3;
  localparam int SECOND_COMMIT_INSTANT = 8;
  localparam int SECOND_ARRIVALS = 3;
  localparam int SECOND_ARRIVAL_AT[SECOND_ARRIVALS] = '{4, 5, -1};

  // Relock cycles around the start step, and the lock edges of the start rule
  localparam int START_EDGES = 7;
  localparam int START_EDGE_OFFSETS[START_EDGES] = '{-4, -2, -1, 0, 1, 2, 4};
  localparam int LOSS_INSTANTS = 8;
  localparam int BACK_INSTANTS = 16;
  localparam int GLITCH_CYCLES = 12;
  localparam int GLITCH_RELOCK = 8;
  localparam int SETTLE_LOCK_CYCLES = 40;
  localparam int LATE_LOSS_CYCLES = 6;

  // Relocks around the clear of a drain by instants, in cycles from channel 0
  // of its first instant, and the pulse after the settle
  localparam int CLEAR_RELOCK_FIRST = 124;
  localparam int CLEAR_RELOCKS = 6;
  localparam int CLEAR_CYCLE = DRAIN_INSTANTS * INSTANT_CYCLES;
  localparam int CLEAR_EARLY_KINDS = 3;
  localparam int CLEAR_LATE_PULSE = 150;

  // Instants of a drain by instants at which the lane locks again before it
  // loses the lock a second time
  localparam int LOST_RELOCKS = 2;
  localparam int LOST_RELOCK_INSTANTS[LOST_RELOCKS] = '{16, 29};

  // Samples in phase that meet the clear of a drain by instants: a valid tag
  // 0, valid low, a wrong tag, then the samples held back 1 to 3 cycles from
  // the first hold kind on
  localparam int CLEAR_SAMPLE_KINDS = 6;
  localparam int CLEAR_FIRST_HOLD = 3;

  // Overrange codes: cycles of samples on a disabled block, and the instant
  // from the origin that a tag error breaks
  localparam int OVERRANGE_DISABLED_CYCLES = 128;
  localparam int OVERRANGE_BREAK_INSTANT = 10;

  // Samples held back past the apply of a drain by the time base, and the
  // cycles from that apply to the stuck check, which the marker of the clear
  // takes 4 cycles to reach
  localparam int CLEAR_QUIET_CYCLES = 800;
  localparam int CLEAR_SHOW_CYCLES = 8;

  // Stuck rounds: cycles from the tag error to the check, inside the invalid
  // gap after it, and the longest wait for the relock
  localparam int STUCK_SHOW_CYCLES = 20;
  localparam int RELOCK_LIMIT_CYCLES = 400;

  // Syncs around a lock lost before a drain begins, in cycles from the start
  // step, the loss or the deciding instant, and the COMMIT write after a sync
  localparam int SYNC_AFTER_LOSS = 20;
  localparam int SYNC_START_DELAYS = 3;
  localparam int SYNC_START_DELAY[SYNC_START_DELAYS] = '{0, 8, 12};
  localparam int SYNC_IN_DRAIN = 60;
  localparam int SYNC_AFTER_ABANDON = 24;
  localparam int SYNC_RUN_CLEAR = 6;
  localparam int SYNC_VALUES = 4;
  localparam longint SYNC_JUMP = 4096;
  localparam int SYNC_PULSE_AFTER = 40;
  localparam int BUSY_LOSS_BEFORE_END = 4;

  // Pulse pair sizes, first and second: 1:1, 4:1 and 1:4
  localparam real PAIR_FIRST[RATIOS] = '{SMALL, 0.4, 0.1};
  localparam real PAIR_SECOND[RATIOS] = '{SMALL, 0.1, 0.4};
  localparam string PAIR_RATIO[RATIOS] = '{"1:1", "4:1", "1:4"};

  logic clk = 1'b0;
  longint cycles = 0;
  lane_env env;
  string top_name;

  always #(HALF_PERIOD_NS) clk = ~clk;

  kgl_lane_tb_if bus (.clk(clk));

  kgl_lane #(
      .SAMPLE_WIDTH(SAMPLE_WIDTH)
  ) u_kgl_lane (
      .clk                      (clk),
      .rst_n                    (bus.rst_n),
      .lane_sample              (bus.lane_sample[SAMPLE_WIDTH-1:0]),
      .lane_tag                 (bus.lane_tag),
      .lane_valid               (bus.lane_valid),
      .ctrl_lane_time_count     (bus.ctrl_lane_time_count),
      .ctrl_lane_time_step      (bus.ctrl_lane_time_step),
      .ctrl_lane_run            (bus.ctrl_lane_run),
      .ctrl_lane_snapshot_enable(bus.ctrl_lane_snapshot_enable),
      .ctrl_lane_cfg            (bus.ctrl_lane_cfg),
      .ctrl_lane_commit         (bus.ctrl_lane_commit),
      .lane_ctrl_commit_ack     (bus.lane_ctrl_commit_ack),
      .lane_ctrl_apply          (bus.lane_ctrl_apply),
      .ctrl_lane_walk_write     (bus.ctrl_lane_walk_write),
      .ctrl_lane_walk_index     (bus.ctrl_lane_walk_index),
      .ctrl_lane_walk_data      (bus.ctrl_lane_walk_data),
      .lane_ctrl_walk_data      (bus.lane_ctrl_walk_data),
      .lane_ctrl_state          (bus.lane_ctrl_state),
      .lane_ctrl_stuck          (bus.lane_ctrl_stuck),
      .lane_ctrl_baseline_valid (bus.lane_ctrl_baseline_valid),
      .lane_ctrl_idle           (bus.lane_ctrl_idle),
      .lane_ctrl_events         (bus.lane_ctrl_events),
      .lane_build_hit_valid     (bus.lane_build_hit_valid),
      .lane_build_hit           (bus.lane_build_hit),
      .lane_egress_snap_valid   (bus.lane_egress_snap_valid),
      .lane_egress_snap_desc    (bus.lane_egress_snap_desc),
      .egress_lane_snap_pop     (bus.egress_lane_snap_pop),
      .egress_lane_snap_read    (bus.egress_lane_snap_read),
      .egress_lane_snap_address (bus.egress_lane_snap_address),
      .lane_egress_snap_data    (bus.lane_egress_snap_data)
  );

  // Isolated pulses from 5% to 95% of full scale

  task automatic case_iso_sweep(int rounds, string record_prefix);
    string options[$];
    lane_settings settings;
    int arguments;
    env.begin_case("iso_sweep", SEED_SWEEP, "iso_sweep", options);
    settings = env.base_settings();
    settings.control(1'b1, 1'b0, 1'b0, 1'b1);

    // the measured run keeps the samples going through the lock, as a scanner does
    if (record_prefix != "") begin
      env.lock_gap = 1'b0;
      env.codes_file = $fopen({record_prefix, ".codes"}, "w");
      env.hits_file = $fopen({record_prefix, ".hits"}, "w");
      env.model_hits_file = $fopen({record_prefix, ".model.hits"}, "w");
      $fdisplay(env.codes_file, "# tb_kgl_lane preset=iso_sweep seed=%0d blocks=1 width=%0d",
                SEED_SWEEP, SAMPLE_WIDTH);
      $fdisplay(env.codes_file, "# pedestal %0d %0d %0d %0d", env.pedestal[0], env.pedestal[1],
                env.pedestal[2], env.pedestal[3]);
      $fdisplay(env.hits_file, "# block channel instant time energy");
      $fdisplay(env.model_hits_file, "# block channel instant time energy");
    end
    env.load_walk(1'b0);
    env.enable(settings);
    env.run_until(SWEEP_FIRST + rounds * SWEEP_PULSES * SWEEP_SPACING);
    env.finish_case();
    env.expect_model("hits plus drain losses", env.model_hits_total + env.model_count(
                     COUNT_DRAIN_LOSS), rounds * SWEEP_PULSES);
    env.expect_model("pile-up count", env.model_count(COUNT_PILEUP), 0);
    env.expect_model("no-time count", env.model_count(COUNT_NO_TIME), 0);

    if (record_prefix != "") begin
      env.lock_gap = 1'b1;
      $fclose(env.codes_file);
      $fclose(env.hits_file);
      $fclose(env.model_hits_file);
      env.codes_file = 0;
      env.hits_file = 0;
      env.model_hits_file = 0;
      arguments = $fopen({record_prefix, ".args"}, "w");
      $fdisplay(arguments, "--clear %0d", env.clear_instant);
      $fclose(arguments);
      arguments = $fopen({record_prefix, ".config"}, "w");
      settings.write_registers(arguments);
      $fclose(arguments);
    end
  endtask

  // Poisson pulses at one window setting

  task automatic case_windows(string name, bit double_mwd, int m1, int m2, int length, int gap,
                              int delay);
    string options[$] = '{"rate=0", "rate.0=900000"};
    lane_settings settings;
    env.begin_case(name, SEED_WINDOWS, "poisson_8m", options);
    settings = env.base_settings();
    settings.control(1'b1, double_mwd, 1'b0, 1'b0);
    settings.windows(m1, m2, length, gap);
    settings.cft(delay, DEFAULT_FRACTION, SAMPLE_WIDTH);
    env.start(settings);
    env.run_instants(WINDOW_INSTANTS);
    env.finish_case();
    env.expect_model("hits present", int'(env.model_hits_total > 0), 1);
  endtask

  task automatic case_drift();
    string options[$] = '{"rate=0", "rate.0=300000"};
    lane_settings settings;
    env.begin_case("baseline_drift", SEED_DRIFT, "baseline_drift", options);
    settings = env.base_settings();
    settings.baseline(2);
    env.start(settings);
    env.run_instants(DRIFT_INSTANTS);
    env.finish_case();
    env.expect_model("hits present", int'(env.model_hits_total > 0), 1);
  endtask

  // Second pulse inside the first one's CFT search range

  task automatic case_pileup_pairs();
    string options[$] = '{"rate=0"};
    lane_settings settings;
    int pairs = 0;
    int timed;
    env.begin_case("pileup_cft_pairs", SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    settings.cft(8, DEFAULT_FRACTION, SAMPLE_WIDTH);
    env.start(settings);
    env.set_origin();
    for (int spacing = PAIR_RESOLUTION; spacing <= PAIR_RESOLUTION + 3; spacing++) begin
      env.pulse(pairs * PAIR_SPACING, SMALL, 0.3, 0.4);
      env.pulse(pairs * PAIR_SPACING + spacing, LARGE, 0.7, 0.4);
      pairs++;
      env.pulse(pairs * PAIR_SPACING, LARGE, 0.5, 0.8);
      env.pulse(pairs * PAIR_SPACING + spacing, SMALL, 0.5, 0.2);
      pairs++;
    end
    env.run_until(int'(env.origin) + pairs * PAIR_SPACING);
    env.finish_case();
    timed = env.model_hits_total + env.model_count(COUNT_NO_TIME);
    env.expect_model("hits plus no-time drops", timed, pairs);
    env.expect_model("pile-up count", env.model_count(COUNT_PILEUP), pairs);
  endtask

  task automatic case_pileup_poisson();
    string options[$];
    lane_settings settings;
    env.begin_case("pileup_cft_poisson", SEED_PILEUP, "pileup_cft", options);
    settings = env.base_settings();
    settings.cft(6, DEFAULT_FRACTION, SAMPLE_WIDTH);
    env.start(settings);
    env.run_instants(POISSON_INSTANTS);
    env.finish_case();
    env.expect_model("pile-up present", int'(env.model_count(COUNT_PILEUP) > 0), 1);
  endtask

  // Pairs whose second arrival is 2 instants before to 2 after the end of busy

  task automatic case_straddle(bit reject);
    string options[$] = '{"rate=0", "sigma=0"};
    lane_settings settings;
    int heff;
    int pair = 0;
    int hits = 0;
    int pileups = 0;
    env.begin_case(reject ? "busy_end_reject" : "busy_end", SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    settings.control(1'b1, 1'b0, reject, 1'b0);
    settings.windows(16, 8, 16, 4);
    settings.holdoff(24);
    heff = settings.heff();
    env.start(settings);
    env.set_origin();
    for (int offset = -2; offset <= 2; offset++) begin
      env.pulse(pair * PAIR_SPACING, SMALL, 0.4, 0.3);
      env.pulse(pair * PAIR_SPACING + heff + offset, SMALL, 0.4, 0.3);
      pair++;
      if (offset < 0) begin
        pileups += reject ? 2 : 1;
        hits += reject ? 0 : 1;
      end else begin
        hits += 2;
      end
    end
    env.run_until(int'(env.origin) + pair * PAIR_SPACING);
    env.finish_case();
    env.expect_model("hits", env.model_hits_total, hits);
    env.expect_model("pile-up count", env.model_count(COUNT_PILEUP), pileups);
  endtask

  // Pairs one instant below and at the effective hold-off

  task automatic case_holdoff(string name, bit double_mwd, int m1, int m2, int length, int gap,
                              int delay, int holdoff);
    string options[$] = '{"rate=0", "sigma=0"};
    lane_settings settings;
    int heff;
    env.begin_case(name, SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    settings.control(1'b1, double_mwd, 1'b0, 1'b0);
    settings.windows(m1, m2, length, gap);
    settings.cft(delay, DEFAULT_FRACTION, SAMPLE_WIDTH);
    settings.holdoff(holdoff);
    heff = settings.heff();
    env.start(settings);
    env.set_origin();
    env.pulse(0, SMALL, 0.3, 0.6);
    env.pulse(heff - 1, LARGE, 0.6, 0.3);
    env.pulse(PAIR_SPACING, SMALL, 0.3, 0.6);
    env.pulse(PAIR_SPACING + heff, LARGE, 0.6, 0.3);
    env.run_until(int'(env.origin) + 2 * PAIR_SPACING);
    env.finish_case();
    env.expect_model("effective hold-off", kgl_dpi_heff(env.model, LANE), heff);
    env.expect_model("hits", env.model_hits_total, 3);
    env.expect_model("pile-up count", env.model_count(COUNT_PILEUP), 1);
  endtask

  // Single MWD, m1 = 32, d = 4, G = 4, L = 16, H = 40, pulses at 0, 38 and 44

  task automatic case_protection(bit reject);
    string options[$] = '{"rate=0", "sigma=0"};
    lane_settings settings;
    env.begin_case(reject ? "protection_reject" : "protection", SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    settings.control(1'b1, 1'b0, reject, 1'b0);
    settings.windows(32, 8, 16, 4);
    settings.cft(4, DEFAULT_FRACTION, SAMPLE_WIDTH);
    settings.holdoff(40);
    env.start(settings);
    env.set_origin();
    env.pulse(0, SMALL, 0.5, 0.5);
    env.pulse(38, SMALL, 0.2, 0.7);
    env.pulse(44, LARGE, 0.7, 0.2);
    env.run_until(int'(env.origin) + PAIR_SPACING);
    env.finish_case();
    env.expect_model("hits", env.model_hits_total, reject ? 0 : 1);
    env.expect_model("pile-up count", env.model_count(COUNT_PILEUP), reject ? 3 : 2);
    if (!reject) env.expect_model("pile-up flag", env.last_model_flags & 1, 1);
  endtask

  // A rejected hit and a protected arrival in the same instant count twice

  task automatic case_reject_at_end();
    string options[$] = '{"rate=0", "sigma=0"};
    lane_settings settings;
    int heff;
    env.begin_case("reject_at_busy_end", SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    settings.control(1'b1, 1'b0, 1'b1, 1'b0);
    settings.windows(32, 8, 16, 4);
    settings.cft(4, DEFAULT_FRACTION, SAMPLE_WIDTH);
    heff = settings.heff();
    env.start(settings);
    env.set_origin();
    env.pulse(0, SMALL, 0.5, 0.5);
    env.pulse(heff - PAIR_RESOLUTION, SMALL, 0.2, 0.7);
    env.pulse(heff, LARGE, 0.7, 0.2);
    env.run_until(int'(env.origin) + PAIR_SPACING);
    env.finish_case();
    env.expect_model("hits", env.model_hits_total, 0);
    env.expect_model("pile-up count", env.model_count(COUNT_PILEUP), 3);
  endtask

  // A pulse that triggers the block but no channel threshold

  task automatic case_no_time();
    string options[$] = '{"rate=0"};
    lane_settings settings;
    env.begin_case("no_time", SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    for (int c = 0; c < CHANNELS; c++) settings.threshold(c, NO_TIME_THRESHOLD);
    env.start(settings);
    env.set_origin();
    env.pulse(0, BELOW_THRESHOLD, 0.5, 0.5);
    env.pulse(PAIR_SPACING, SMALL, 0.5, 0.5);
    env.run_until(int'(env.origin) + 2 * PAIR_SPACING);
    env.finish_case();
    env.expect_model("no-time count", env.model_count(COUNT_NO_TIME), 1);
    env.expect_model("hits", env.model_hits_total, 1);
  endtask

  // Tag errors in mid-traffic: a lost valid while busy, wrong tags at both ends of an instant

  task automatic case_tag_errors();
    string options[$] = '{"rate=0", "rate.0=600000"};
    lane_settings settings;
    env.begin_case("tag_errors", SEED_FAULTS, "poisson_8m", options);
    settings = env.base_settings();
    env.start(settings);
    env.run_instants(1000);
    env.set_origin();
    env.pulse(0, LARGE, 0.5, 0.5);
    env.tag_fault(10, 1, 1'b0, LOCK_GAP_CYCLES);
    env.tag_fault(1500, 3, 1'b1, LOCK_GAP_CYCLES);
    env.tag_fault(3000, 0, 1'b1, LOCK_GAP_CYCLES);
    env.run_until(int'(env.origin) + 4500);
    env.finish_case();
    env.expect_model("tag errors", env.model_count(COUNT_TAG_ERRORS), 3);
    env.expect_model("drain loss present", int'(env.model_count(COUNT_DRAIN_LOSS) > 0), 1);
  endtask

  // Window changes in mid-traffic, the first one while a hit is open

  task automatic case_window_change();
    string options[$] = '{"rate=0", "rate.0=900000"};
    lane_settings first;
    lane_settings second;
    lane_settings third;
    int hits_before;
    env.begin_case("window_change", SEED_CHANGE, "poisson_8m", options);
    first  = env.base_settings();
    second = env.base_settings();
    second.control(1'b1, 1'b1, 1'b0, 1'b0);
    second.windows(12, 20, 24, 8);
    second.cft(5, 90, SAMPLE_WIDTH);
    second.holdoff(60);
    second.baseline(2);
    third = env.base_settings();
    third.windows(24, 8, 8, 2);
    third.cft(3, 110, SAMPLE_WIDTH - 1);
    third.holdoff(30);
    third.baseline(4);
    env.start(first);
    env.run_instants(1500);
    env.set_origin();
    env.pulse(0, LARGE, 0.5, 0.5);
    env.run_until(int'(env.origin) + 5);
    env.commit(second);
    env.run_instants(3000);
    hits_before = env.model_hits_total;
    env.commit(third);
    env.run_instants(3000);
    env.finish_case();
    env.expect_model("hits after the last change", int'(env.model_hits_total > hits_before), 1);
  endtask

  task automatic case_overrange();
    string options[$] = '{"rate=0", "rate.0=900000"};
    lane_settings settings;
    env.begin_case("overrange", SEED_FAULTS, "overrange", options);
    settings = env.base_settings();
    env.start(settings);
    env.set_origin();
    env.pulse(500, -1.0, 0.0, 0.0);
    env.pulse(2500, 2.0, 1.0, 1.0);
    env.run_until(int'(env.origin) + POISSON_INSTANTS);
    env.finish_case();
    env.expect_model("overrange present", int'(env.model_count(COUNT_OVERRANGE) > 0), 1);
  endtask

  task automatic case_stuck();
    string options[$] = '{"rate=0", "rate.0=600000"};
    lane_settings settings;
    env.begin_case("stuck", SEED_FAULTS, "poisson_8m", options);
    settings = env.base_settings();
    settings.stuck_limit(STUCK_LIMIT);
    env.start(settings);
    env.set_origin();
    env.stuck(1, 300, 1300, env.pedestal[1] + 37);
    env.stuck(2, 2000, 2600, env.pedestal[2] - 5);
    env.run_until(int'(env.origin) + 3500);
    env.finish_case();
    env.expect_model("stuck events", env.model_count(COUNT_STUCK_EVENTS), 2);
  endtask

  // Reset while a hit is open, with a valid tag-0 sample in the first cycle after it

  task automatic case_reset();
    string options[$] = '{"rate=0", "rate.0=900000"};
    lane_settings settings;
    env.begin_case("reset_mid_traffic", SEED_RESET, "poisson_8m", options);
    settings = env.base_settings();
    env.start(settings);
    env.run_instants(2000);
    env.set_origin();
    env.pulse(0, LARGE, 0.5, 0.5);
    env.run_until(int'(env.origin) + 6);
    while ((env.stimulus_cycle - env.skew) % INSTANT_CYCLES != 0) env.step();
    env.reset(1'b1);

    // the walk table must survive, so it is not written again
    env.enable(settings);
    env.run_instants(3000);
    env.finish_case();
    env.expect_model("hits after reset", int'(env.model_hits_total > 0), 1);
  endtask

  // The run bit clears while a hit is open and again two instants after an
  // arrival, and is set again two instants after another arrival

  task automatic case_run_toggle();
    string options[$] = '{"rate=0", "sigma=0"};
    lane_settings settings;
    env.begin_case("run_toggle", SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    env.start(settings);
    env.set_origin();
    env.pulse(0, SMALL, 0.5, 0.5);
    env.pulse(PAIR_SPACING, SMALL, 0.3, 0.3);
    env.pulse(2 * PAIR_SPACING - RUN_EDGE_INSTANTS, SMALL, 0.7, 0.3);
    env.pulse(3 * PAIR_SPACING, SMALL, 0.3, 0.7);
    env.pulse(4 * PAIR_SPACING - RUN_EDGE_INSTANTS, SMALL, 0.7, 0.7);
    env.run_until(int'(env.origin) + PAIR_RESOLUTION);
    env.request_run(1'b0);
    env.run_until(int'(env.origin) + 2 * PAIR_SPACING);
    env.request_run(1'b1);
    env.run_until(int'(env.origin) + 4 * PAIR_SPACING);
    env.request_run(1'b0);
    env.run_until(int'(env.origin) + 5 * PAIR_SPACING);
    env.finish_case();
    env.expect_model("hits", env.model_hits_total, 3);
    env.expect_model("pile-up count", env.model_count(COUNT_PILEUP), 0);
  endtask

  // Lock on the first tag-0 sample after the enabling apply, and relock on the
  // first one after a tag error, with no gap in the samples

  task automatic case_lock_immediate();
    string options[$] = '{"rate=0", "rate.0=900000"};
    lane_settings settings;
    env.begin_case("lock_without_gap", SEED_FAULTS, "poisson_8m", options);
    env.lock_gap = 1'b0;
    settings = env.base_settings();
    env.start(settings);
    env.set_origin();
    env.tag_fault(1000, 2, 1'b0, 0);
    env.run_until(int'(env.origin) + 2500);
    env.finish_case();
    env.lock_gap = 1'b1;
  endtask

  // Commits to an idle, locked block, one after the other

  task automatic case_commit_idle();
    string options[$] = '{"rate=0"};
    lane_settings settings;
    lane_settings change;
    env.begin_case("commit_idle_twice", SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    change   = env.base_settings();
    change.windows(24, 8, 8, 2);
    change.baseline(4);
    env.start(settings);
    for (int round = 0; round < 3; round++) begin
      env.run_instants(300);
      env.commit(round % 2 == 0 ? change : settings);
      env.wait_idle();
      env.set_origin();
      env.pulse(0, SMALL, 0.4, 0.6);
      env.run_instants(PAIR_SPACING);
    end
    env.finish_case();
    env.expect_model("hits", env.model_hits_total, 3);
  endtask

  // Commits to an idle and a busy block with the lane skewed by 0 to 3 cycles, so
  // the deciding channel-3 sample falls in each of the cycles S + 3 to S + 6

  task automatic case_commit_skew(int skew);
    string options[$];
    lane_settings settings;
    lane_settings change;
    string state;
    options = '{"rate=0", $sformatf("skew.0=%0d", skew)};
    env.begin_case($sformatf("commit_skew_%0d", skew), SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    change   = env.base_settings();
    change.windows(24, 8, 8, 2);
    env.start(settings);
    for (int busy = 0; busy < 2; busy++) begin
      for (int round = 0; round < 2; round++) begin
        env.set_origin();
        if (busy != 0) env.pulse(0, SMALL, 0.5, 0.5);
        env.run_until(int'(env.origin) + 2 * PAIR_RESOLUTION + round);
        env.commit(round == 0 ? change : settings);
        env.run_cycles(COMMIT_SINGLE_WAIT);
        state = (busy != 0) ? "busy" : "idle";
        if (env.commit_pending)
          env.error({"a commit offered from its slot is not taken while ", state});
        env.wait_idle();
      end
    end
    env.finish_case();
  endtask

  task automatic case_time_wrap();
    string options[$] = '{"rate=0", "rate.0=900000"};
    lane_settings settings;
    env.begin_case("time_wrap", SEED_WRAP, "poisson_8m", options);
    settings = env.base_settings();
    env.load_walk(1'b1);
    env.load_time((longint'(1) << SAMPLE_COUNT_W) - WRAP_MARGIN);
    env.enable(settings);
    env.run_instants(POISSON_INSTANTS);
    env.finish_case();
    env.expect_model("count wrapped", int'(kgl_dpi_count(env.model) < 4 * WRAP_MARGIN), 1);
  endtask

  // A tag error after a commit is taken: while the block still finishes its hit,
  // and in the cycles between the acknowledge and the deciding instant

  task automatic case_commit_tag_error();
    string options[$] = '{"rate=0"};
    lane_settings settings;
    lane_settings change;
    env.begin_case("commit_tag_error", SEED_FAULTS, "iso_sweep", options);
    settings = env.base_settings();
    change   = env.base_settings();
    change.windows(24, 8, 8, 2);
    env.start(settings);
    env.set_origin();
    env.pulse(0, SMALL, 0.5, 0.5);
    env.tag_fault(16, 1, 1'b1, LOCK_GAP_CYCLES);
    env.run_until(int'(env.origin) + 6);
    env.commit(change);
    env.wait_idle();
    for (int delay = 0; delay < INSTANT_CYCLES; delay++) begin
      env.run_instants(PAIR_RESOLUTION);
      env.commit(delay % 2 == 0 ? settings : change);
      while (env.commit_pending) env.step();
      env.tag_faults.push_back('{cycle: env.stimulus_cycle + delay, wrong_tag: 1'b0,
                               quiet_cycles: LOCK_GAP_CYCLES});
      env.wait_idle();
    end
    env.set_origin();
    env.pulse(0, SMALL, 0.5, 0.5);
    env.run_until(int'(env.origin) + PAIR_SPACING);
    env.finish_case();
    env.expect_model("tag errors", env.model_count(COUNT_TAG_ERRORS), 1 + INSTANT_CYCLES);
    env.expect_model("hits", env.model_hits_total, 1);
  endtask

  // A commit to an idle or a busy block, then a tag error in instant D + j of
  // its drain, in every slot of that instant. The samples come back with the
  // first or the second tag 0 after the apply, or 8 instants after the error
  // while the drain still runs. Point 0 is the deciding instant of an idle
  // block, which leaves a drain by the time base.

  task automatic case_drain_lock_loss(int skew, bit busy);
    string options[$];
    lane_settings settings[2];
    lane_settings next;
    int point;
    int first;
    int decided;
    int fault;
    int back;
    int dead;
    int drain_dead;
    string label;
    int round = 0;
    options = '{"rate=0", "sigma=0", $sformatf("skew.0=%0d", skew)};
    env.begin_case($sformatf("drain_lock_loss_%s_%0d", busy ? "busy" : "idle", skew), SEED_FAULTS,
                   "iso_sweep", options);
    env.lock_gap = 1'b0;
    settings[0]  = env.base_settings();
    settings[0].baseline(0);
    settings[1] = settings[0].copy();
    settings[1].windows(24, 8, 8, 2);
    env.start(settings[0]);
    foreach (DRAIN_LOSS_POINTS[index]) begin
      point = DRAIN_LOSS_POINTS[index];
      for (int slot = 0; slot < CHANNELS; slot++) begin
        for (int relock = 0; relock < 3; relock++) begin
          if (point == 0 && (busy || relock == RELOCK_IN_DRAIN)) continue;
          if (relock == RELOCK_IN_DRAIN && point + LOCK_GAP_INSTANTS >= DRAIN_INSTANTS) continue;
          round++;
          next = settings[round%2];
          env.set_origin();
          env.pulse(0, SMALL, 0.5, 0.5);
          env.run_until(int'(env.origin) + (busy ? PAIR_RESOLUTION : 2 * HOLDOFF_MIN));
          dead = env.model_count(COUNT_DEAD_TIME);
          env.commit(next);
          first = env.decide_cycle();

          // dead time counts the drain instants received and the steps while unlocked
          if (point == 0) begin
            fault = first + slot;
            back = first + (DRAIN_INSTANTS + relock + 1) * INSTANT_CYCLES;
            drain_dead = DRAIN_INSTANTS;
          end else begin
            env.wait_drain(decided);
            if (!busy) env.expect_model("first drain cycle", decided, first);
            first = decided;
            dead  = env.model_count(COUNT_DEAD_TIME) - 1;
            fault = first + point * INSTANT_CYCLES + slot;
            if (relock == RELOCK_IN_DRAIN) begin
              back = first + (point + LOCK_GAP_INSTANTS) * INSTANT_CYCLES;
              drain_dead = DRAIN_INSTANTS - LOCK_GAP_INSTANTS + env.steps_within(fault, back);
            end else begin
              back = first + (DRAIN_INSTANTS + relock) * INSTANT_CYCLES;
              drain_dead = point +
                  env.steps_within(fault, first + (DRAIN_INSTANTS - 1) * INSTANT_CYCLES);
            end
          end
          env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'(slot % 2),
                                   quiet_cycles: back - fault - 1});

          env.wait_idle();
          label = $sformatf("dead time of round %0d (D + %0d, slot %0d, relock %0d)", round, point,
                            slot, relock);
          env.expect_model(label, env.model_count(COUNT_DEAD_TIME) - dead,
                           drain_dead + next.settle());
        end
      end
    end
    env.finish_case();
    env.lock_gap = 1'b1;
    env.expect_model("tag errors", env.model_count(COUNT_TAG_ERRORS), round);
    env.expect_model("hits", env.model_hits_total, round);
  endtask

  // An idle block loses its lock in instant D + 1 to D + 3 of a drain by
  // instants and locks again at D + 2 to D + 6, so the relock can come before
  // the block stage reaches D. Dead time counts the drain instants received
  // and the steps while unlocked, checked on the lane against the
  // specification as well as in the model.

  task automatic case_early_relock(int skew);
    string options[$];
    lane_settings settings[2];
    lane_settings next;
    int first;
    int fault;
    int back;
    int expected;
    int lane_before;
    int model_before;
    int lane_dead;
    string label;
    int round = 0;
    options = '{"rate=0", "sigma=0", $sformatf("skew.0=%0d", skew)};
    env.begin_case($sformatf("early_relock_%0d", skew), SEED_FAULTS, "iso_sweep", options);
    env.lock_gap = 1'b0;
    settings[0]  = env.base_settings();
    settings[0].baseline(0);
    settings[1] = settings[0].copy();
    settings[1].windows(24, 8, 8, 2);
    env.start(settings[0]);
    for (int point = 1; point <= EARLY_LOSS_LAST; point++) begin
      for (int slot = 0; slot < CHANNELS; slot++) begin
        for (int relock = point + 1; relock <= EARLY_RELOCK_LAST; relock++) begin
          round++;
          next = settings[round%2];
          env.set_origin();
          env.pulse(0, SMALL, 0.5, 0.5);
          env.run_until(int'(env.origin) + 2 * HOLDOFF_MIN);
          lane_before = env.lane_count[COUNT_DEAD_TIME];
          model_before = env.model_count(COUNT_DEAD_TIME);
          env.commit(next);
          env.wait_drain(first);
          fault = first + point * INSTANT_CYCLES + slot;
          back = first + relock * INSTANT_CYCLES;
          expected = DRAIN_INSTANTS - (relock - point) + env.steps_within(fault, back) +
              next.settle();
          env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'(slot % 2),
                                   quiet_cycles: back - fault - 1});

          env.wait_idle();
          env.run_instants(PAIR_RESOLUTION);
          label = $sformatf("dead time of round %0d (loss D + %0d slot %0d, relock D + %0d)",
                            round, point, slot, relock);
          env.expect_model(label, env.model_count(COUNT_DEAD_TIME) - model_before, expected);
          lane_dead = env.lane_count[COUNT_DEAD_TIME] - lane_before;
          if (lane_dead != expected) begin
            env.error($sformatf("%s: %0d on the lane, the specification gives %0d", label,
                                lane_dead, expected));
          end
        end
      end
    end
    env.finish_case();
    env.lock_gap = 1'b1;
    env.expect_model("tag errors", env.model_count(COUNT_TAG_ERRORS), round);
  endtask

  // A commit written with a sync accepted in each phase of the same instant,
  // loading the count that the next step brings anyway. The sync starts no
  // commit, so a disabled block and then an idle one start it one step later.
  // A second sync of the same kind comes inside the drain by the time base.

  task automatic case_sync_commit(int skew);
    string options[$];
    lane_settings settings;
    lane_settings change;
    lane_settings off;
    int start;
    int first;
    int decided;
    longint count;
    longint second;
    options = '{"rate=0", "sigma=0", $sformatf("skew.0=%0d", skew)};
    env.begin_case($sformatf("sync_commit_%0d", skew), SEED_FAULTS, "iso_sweep", options);
    settings = env.base_settings();
    settings.baseline(0);
    change = settings.copy();
    change.windows(24, 8, 8, 2);
    off = settings.copy();
    off.control(1'b0, 1'b0, 1'b0, 1'b0);
    env.load_walk(1'b1);
    for (int sync_phase = 0; sync_phase < INSTANT_CYCLES; sync_phase++) begin
      // K + 1 from the sync, the start at K + 2 and 32 steps, one of them a
      // sync in phase 3, while a sync in another phase adds a count
      env.sync_next_count(sync_phase, settings, count, start);
      env.run_instants(DRAIN_SYNC_INSTANTS);
      env.sync_next_count(sync_phase, null, second, start);
      env.wait_apply();
      env.expect_model($sformatf("count at the apply with syncs in phase %0d", sync_phase),
                       int'(kgl_dpi_count(env.model) - count),
                       DRAIN_INSTANTS + 2 + ((sync_phase < INSTANT_CYCLES - 1) ? 1 : 0));
      env.wait_state(BLOCK_IDLE);

      env.sync_next_count(sync_phase, change, count, start);
      first = env.deciding_cycle(start);
      env.wait_drain(decided);
      env.expect_model($sformatf("first drain cycle after a sync in phase %0d", sync_phase),
                       decided, first);
      env.wait_state(BLOCK_IDLE);

      env.commit(off);
      env.wait_state(BLOCK_DISABLED);
    end
    env.finish_case();
  endtask

  // A commit to an idle block, a tag error in its deciding instant and the
  // samples back 1 to 3 instants later, so the lane locks again around the
  // first step of the drain by the time base

  task automatic case_relock_timed_drain(int skew);
    string options[$];
    lane_settings settings[2];
    int first;
    int fault;
    options = '{"rate=0", "sigma=0", $sformatf("skew.0=%0d", skew)};
    env.begin_case($sformatf("relock_timed_drain_%0d", skew), SEED_FAULTS, "iso_sweep", options);
    env.lock_gap = 1'b0;
    settings[0]  = env.base_settings();
    settings[0].baseline(0);
    settings[1] = settings[0].copy();
    settings[1].windows(24, 8, 8, 2);
    env.start(settings[0]);
    for (int later = 1; later <= RELOCK_INSTANTS; later++) begin
      for (int slot = 0; slot < CHANNELS; slot++) begin
        env.run_instants(PAIR_RESOLUTION);
        env.commit(settings[(slot+1)%2]);
        first = env.decide_cycle();
        fault = first + slot;
        env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'(slot % 2),
                                 quiet_cycles: first + later * INSTANT_CYCLES - fault - 1});
        env.wait_idle();
      end
    end
    env.finish_case();
    env.lock_gap = 1'b1;
    env.expect_model("tag errors", env.model_count(COUNT_TAG_ERRORS), RELOCK_INSTANTS * CHANNELS);
  endtask

  // A tag error in each slot of the instant a + Heff, where the hit would leave

  task automatic case_abandon_leaving();
    string options[$] = '{"rate=0", "sigma=0"};
    lane_settings settings;
    int heff;
    int opened;
    env.begin_case("abandon_leaving", SEED_FAULTS, "iso_sweep", options);
    settings = env.base_settings();
    heff = settings.heff();
    env.start(settings);
    for (int slot = 0; slot < CHANNELS; slot++) begin
      env.set_origin();
      env.pulse(0, SMALL, 0.5, 0.5);
      env.wait_instant_state(BLOCK_BUSY, opened);
      env.tag_faults.push_back('{cycle: opened + heff * INSTANT_CYCLES + slot,
                               wrong_tag: 1'(slot % 2), quiet_cycles: LOCK_GAP_CYCLES});
      env.wait_idle();
    end
    env.finish_case();
    env.expect_model("hits", env.model_hits_total, 0);
    env.expect_model("drain losses", env.model_count(COUNT_DRAIN_LOSS), CHANNELS);
    env.expect_model("tag errors", env.model_count(COUNT_TAG_ERRORS), CHANNELS);
  endtask

  // Channel 1 repeats one code past the 16-bit run counter at the largest
  // stuck limit, with a hit while it is stuck and one after it moves again

  task automatic case_stuck_saturation();
    string options[$] = '{"rate=0"};
    lane_settings settings;
    env.begin_case("stuck_saturation", SEED_FLAGS, "iso_sweep", options);
    settings = env.base_settings();
    settings.stuck_limit(STUCK_LIMIT_MAX);
    env.start(settings);
    env.set_origin();
    env.stuck(1, 0, STUCK_HOLD_INSTANTS, env.pedestal[1] + 3);
    env.pulse(STUCK_HOLD_INSTANTS - PAIR_SPACING, SMALL, 0.6, 0.4);
    env.pulse(STUCK_HOLD_INSTANTS + PAIR_SPACING, SMALL, 0.6, 0.4);
    env.run_until(int'(env.origin) + STUCK_HOLD_INSTANTS + 2 * PAIR_SPACING);
    env.finish_case();
    env.expect_model("stuck events", env.model_count(COUNT_STUCK_EVENTS), 1);
    env.expect_model("hits", env.model_hits_total, 2);
    env.expect_model("hits with the stuck flag", env.flag_hits[2], 1);
  endtask

  // Snapshots of every hit, read back as the egress reads them. PRE and POST
  // reach the lane unclamped here, so an empty window must give one word.

  task automatic case_snapshot_window(int pre, int post);
    string options[$] = '{"rate=0"};
    lane_settings settings;
    env.begin_case($sformatf("snapshot_window_%0d_%0d", pre, post), SEED_FLAGS, "iso_sweep",
                   options);
    env.snapshots = 1'b1;
    settings = env.base_settings();
    settings.snapshot(pre, post, 0);
    env.start(settings);
    env.set_origin();
    for (int index = 0; index < SNAPSHOT_PULSES; index++) begin
      env.pulse(index * PAIR_SPACING, SMALL, 0.3 + 0.1 * index, 0.6);
    end
    env.run_until(int'(env.origin) + SNAPSHOT_PULSES * PAIR_SPACING);
    env.finish_case();
    env.expect_model("hits", env.model_hits_total, SNAPSHOT_PULSES);
    env.expect_model("snapshots compared", env.snap_compared, SNAPSHOT_PULSES);
  endtask

  // A fault case at one lane skew, started with the first of two settings
  // that differ in their windows

  task automatic begin_skew_case(string name, int skew, output lane_settings settings[2]);
    string options[$] = '{"rate=0", "sigma=0", $sformatf("skew.0=%0d", skew)};
    env.begin_case($sformatf("%s_%0d", name, skew), SEED_FAULTS, "iso_sweep", options);
    env.lock_gap = 1'b0;
    settings[0]  = env.base_settings();
    settings[0].baseline(0);
    settings[1] = settings[0].copy();
    settings[1].windows(24, 8, 8, 2);
    env.start(settings[0]);
  endtask

  // A tag error, valid low for the longest hold-off after it, and the start
  // step of a commit written in the next step cycle, which is a step cycle

  task automatic unlock_before_start(output int start);
    env.run_instants(PAIR_RESOLUTION);
    env.tag_faults.push_back('{cycle: env.stimulus_cycle + 1, wrong_tag: 1'b0,
                             quiet_cycles: HOLDOFF_MAX * INSTANT_CYCLES});
    env.run_instants(PAIR_RESOLUTION);
    while (env.phase != INSTANT_CYCLES - 1) env.step();
    start = env.stimulus_cycle + INSTANT_CYCLES;
  endtask

  // A commit to a lane unlocked that way, which locks again on the tag 0 at
  // the start step, or at the first channel 0 from it on, plus the offset

  task automatic relock_round(lane_settings settings, int offset, bit from_first);
    int start;
    unlock_before_start(start);
    env.quiet_until = (from_first ? env.deciding_cycle(start) : start) + offset;
    env.commit(settings);
    env.wait_idle();
  endtask

  task automatic end_skew_case(int tag_errors);
    env.finish_case();
    env.lock_gap = 1'b1;
    env.expect_model("tag errors", env.model_count(COUNT_TAG_ERRORS), tag_errors);
  endtask

  // A commit written while the lane is unlocked after a tag error, with the
  // lane locking again one instant before the start step, at the first tag 0
  // from the start step on, or one instant after that

  task automatic case_relock_at_start(int skew);
    lane_settings settings[2];
    int round = 0;
    begin_skew_case("relock_at_start", skew, settings);
    for (int offset = -1; offset <= 1; offset++) begin
      round++;
      relock_round(settings[round%2], offset * INSTANT_CYCLES, 1'b1);
    end
    end_skew_case(round);
  endtask

  // A relock in the cycle of the start step, or 1, 2 or 4 cycles before or
  // after it. Only the offsets that fall on a channel-0 sample of this skew run.

  task automatic case_relock_edges(int skew);
    lane_settings settings[2];
    int offsets[$];
    int round = 0;
    begin_skew_case("relock_edges", skew, settings);
    while (env.phase != INSTANT_CYCLES - 1) env.step();
    foreach (START_EDGE_OFFSETS[index]) begin
      if (env.cycle_offset(env.stimulus_cycle + START_EDGE_OFFSETS[index] - skew) == 0) begin
        offsets.push_back(START_EDGE_OFFSETS[index]);
      end
    end
    foreach (offsets[index]) begin
      round++;
      relock_round(settings[round%2], offsets[index], 1'b0);
    end
    end_skew_case(round);
  endtask

  // A lane unlocked at the start step locks again one step later, then loses
  // the lock in drain instant 8, in every slot, and comes back inside the
  // drain or after the apply

  task automatic case_relock_lost_in_drain(int skew);
    lane_settings settings[2];
    int start;
    int relock;
    int fault;
    int back;
    int round = 0;
    begin_skew_case("relock_lost_in_drain", skew, settings);
    for (int after_apply = 0; after_apply < 2; after_apply++) begin
      for (int slot = 0; slot < CHANNELS; slot++) begin
        round++;
        unlock_before_start(start);
        relock = env.deciding_cycle(start + INSTANT_CYCLES);
        env.quiet_until = relock;
        fault = relock + LOSS_INSTANTS * INSTANT_CYCLES + slot;
        back = (after_apply != 0) ? start + (DRAIN_INSTANTS + 2) * INSTANT_CYCLES :
            relock + BACK_INSTANTS * INSTANT_CYCLES;
        env.commit(settings[round%2]);
        env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'(slot % 2),
                                 quiet_cycles: back - fault - 1});
        env.wait_idle();
      end
    end
    end_skew_case(2 * round);
  endtask

  // The lock changes in the cycles before the start step, while the block
  // stage still shows older instants: lost and regained (the lane is locked
  // at the step but its instants before the relock refuse the commit), lost
  // in settle, and lost while idle (the lane is unlocked at the step)

  task automatic case_start_lock_loss(int skew);
    lane_settings settings[2];
    int start;
    int round = 0;
    begin_skew_case("start_lock_loss", skew, settings);
    for (int slot = 0; slot < CHANNELS; slot++) begin
      round++;
      env.run_instants(PAIR_RESOLUTION);
      while (env.phase != INSTANT_CYCLES - 1) env.step();
      start = env.stimulus_cycle + INSTANT_CYCLES + SETTLE_LOCK_CYCLES;
      env.tag_faults.push_back('{cycle: start - GLITCH_CYCLES - slot, wrong_tag: 1'b0,
                               quiet_cycles: GLITCH_CYCLES + slot - GLITCH_RELOCK - 1});
      env.run_cycles(SETTLE_LOCK_CYCLES);
      env.commit(settings[round%2]);
      env.wait_idle();
    end
    for (int settle = 0; settle < 2; settle++) begin
      round++;
      if (settle != 0) begin
        env.tag_faults.push_back('{cycle: env.stimulus_cycle + 1, wrong_tag: 1'b0,
                                 quiet_cycles: HOLDOFF_MAX * INSTANT_CYCLES});
      end
      env.run_instants(PAIR_RESOLUTION);
      while (env.phase != INSTANT_CYCLES - 1) env.step();
      start = env.stimulus_cycle + INSTANT_CYCLES + SETTLE_LOCK_CYCLES;
      if (settle != 0) env.quiet_until = start - SETTLE_LOCK_CYCLES;
      env.tag_faults.push_back('{cycle: start - LATE_LOSS_CYCLES, wrong_tag: 1'b1,
                               quiet_cycles: LATE_LOSS_CYCLES + BACK_INSTANTS * INSTANT_CYCLES});
      env.run_cycles(SETTLE_LOCK_CYCLES);
      env.commit(settings[round%2]);
      env.wait_idle();
    end
    end_skew_case(round + 1);
  endtask

  // Pulses in the last drain instants and the first one after the apply, whose
  // arrivals are decided under the settings of their own epoch

  task automatic case_arrival_at_apply();
    string options[$] = '{"rate=0", "sigma=0"};
    lane_settings settings[2];
    int drain_first;
    int pulse_at;
    int losses;
    env.begin_case("arrival_at_apply", SEED_PAIRS, "iso_sweep", options);
    settings[0] = env.base_settings();
    settings[0].baseline(0);
    settings[1] = settings[0].copy();
    settings[1].windows(24, 8, 8, 2);
    env.start(settings[0]);
    env.set_origin();
    foreach (APPLY_PULSE_INSTANTS[index]) begin
      env.run_instants(PAIR_RESOLUTION);
      env.commit(settings[(index+1)%2]);
      drain_first = (env.decide_cycle() - env.skew) / INSTANT_CYCLES - int'(env.origin);
      pulse_at = drain_first + APPLY_PULSE_INSTANTS[index];
      env.pulse(pulse_at, SMALL, 0.5, 0.5);
      env.wait_idle();
    end
    env.finish_case();
    losses = env.model_count(COUNT_DRAIN_LOSS);

    // a tail cut by the clear can give a second arrival in settle
    env.expect_model("a drain loss for every pulse", int'(losses >= APPLY_PULSES), 1);
  endtask

  // Dead time by the specification of a drain by the time base that starts at
  // step cycle start and locks again in cycle relock: every step up to the
  // relock, then every drain instant whose channel 3 comes before the apply,
  // each while the run bit is set (in the cycle before the step, or in the
  // channel-3 cycle). The run bit is clear from cycle clear_first to
  // clear_last. A lock lost again in cycle loss raises the count to the steps
  // so far, and the steps after it count as well.
  function automatic bit run_set(int at, int clear_first, int clear_last);
    return at < clear_first || at > clear_last;
  endfunction

  function automatic int relocked_dead(int start, int relock, int loss, int clear_first,
                                       int clear_last);
    int apply = start + DRAIN_INSTANTS * INSTANT_CYCLES;
    int instants_end = (loss >= 0) ? loss : apply;
    int dead = 0;
    int steps = 0;
    int later = 0;
    for (int step = start + INSTANT_CYCLES; step <= relock; step += INSTANT_CYCLES) begin
      dead += int'(run_set(step - 1, clear_first, clear_last));
    end
    for (int last = relock + CHANNELS - 1; last < instants_end; last += INSTANT_CYCLES) begin
      dead += int'(run_set(last, clear_first, clear_last));
    end
    if (loss < 0) return dead;
    for (int step = start + INSTANT_CYCLES; step <= apply; step += INSTANT_CYCLES) begin
      if (step <= loss) steps += int'(run_set(step - 1, clear_first, clear_last));
      else later += int'(run_set(step - 1, clear_first, clear_last));
    end
    return ((steps > dead) ? steps : dead) + later;
  endfunction

  // A drain by instants from D loses its lock in instant D + 8 and the lane
  // locks again on a tag 0 in cycle t0(D) + 124 to t0(D) + 129, its samples
  // slipped by the cycles that bring its tag 0 there. The clear meets the
  // sample of t0(D) + 128, so a lane then inside an instant drops it without a
  // tag error and settles from its next tag 0. A pulse arrives in the first or
  // second instant after the relock, or none does, and one more after settle.

  task automatic case_relock_clear(int skew);
    lane_settings settings[2];
    lane_settings next;
    int first;
    int fault;
    int relock;
    int shift;
    int relock_instant;
    int late;
    int settle_cycle;
    int expected;
    int counted;
    int dead;
    int lane_dead;
    string label;
    int round = 0;
    begin_skew_case("relock_clear", skew, settings);
    env.set_origin();
    for (int early = 0; early < CLEAR_EARLY_KINDS; early++) begin
      for (int offset = CLEAR_RELOCK_FIRST; offset < CLEAR_RELOCK_FIRST + CLEAR_RELOCKS;
           offset++) begin
        round++;
        next = settings[round%2];
        env.run_instants(PAIR_RESOLUTION);
        env.commit(next);
        env.wait_drain(first);
        dead = env.model_count(COUNT_DEAD_TIME) - 1;
        lane_dead = env.lane_count[COUNT_DEAD_TIME];

        // valid low from the fault to the relock, with the slip inside the gap
        fault = first + LOSS_INSTANTS * INSTANT_CYCLES + round % CHANNELS;
        relock = first + offset;
        shift = offset % INSTANT_CYCLES;
        env.slip(fault + 1, shift);
        env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'b0,
                                 quiet_cycles: relock - fault - 1});
        relock_instant = (relock - env.skew - shift) / INSTANT_CYCLES - int'(env.origin);
        if (early != 0) begin
          env.pulse(relock_instant + early - 1 - ARRIVAL_LAG, SMALL, 0.5, 0.5);
        end
        late = relock_instant + next.settle() + CLEAR_LATE_PULSE;
        env.pulse(late - ARRIVAL_LAG, SMALL, 0.5, 0.5);

        env.wait_idle();
        label = $sformatf("round %0d (relock in cycle %0d of the drain, pulse kind %0d)", round,
                          offset, early);
        settle_cycle = -1;
        for (int index = env.model_trace.size() - 1; index >= 0 && settle_cycle < 0; index--) begin
          if (env.model_trace[index].state == int'(BLOCK_SETTLE)) begin
            settle_cycle = env.model_trace[index].cycle - SHOW_DRAIN_SETTLE;
          end
        end
        expected = (offset < CLEAR_CYCLE) ? relock + INSTANT_CYCLES : relock;
        env.expect_model({"first settle cycle of ", label}, settle_cycle - first, expected - first);
        if (early == 0) begin
          // steps while unlocked up to the relock, at most t0(D) + 124
          counted = (offset < CLEAR_CYCLE - INSTANT_CYCLES) ? offset : CLEAR_CYCLE - INSTANT_CYCLES;
          expected = LOSS_INSTANTS + env.steps_within(fault, first + counted) +
              int'(offset == CLEAR_CYCLE - INSTANT_CYCLES) + next.settle();
          env.expect_model({"dead time of ", label}, env.model_count(COUNT_DEAD_TIME) - dead,
                           expected);
        end
        env.run_until(int'(env.origin) + late + 2 * HOLDOFF_MIN);
        env.wait_idle();
        compare_round_dead(label, lane_dead, dead);
      end
    end
    end_skew_case(round);
  endtask

  // Lets the model reach the apply of the drain under way and checks the dead
  // time the drain added since dead_before
  task automatic expect_drain_dead(string label, int dead_before, int expected);
    env.wait_apply();
    env.expect_model(label, env.model_count(COUNT_DEAD_TIME) - dead_before, expected);
  endtask

  // Tag errors of one round on both sides, after compare_round_dead
  task automatic compare_round_errors(string label, int lane_before, int model_before);
    int lane_errors = env.lane_count[COUNT_TAG_ERRORS] - lane_before;
    int model_errors = env.model_count(COUNT_TAG_ERRORS) - model_before;
    if (lane_errors != model_errors) begin
      env.error($sformatf("%s: %0d tag errors on the lane, %0d in the model", label, lane_errors,
                          model_errors));
    end
  endtask

  // Dead time of one round on both sides, once the lane's last strobes are in
  task automatic compare_round_dead(string label, int lane_before, int model_before);
    int lane_dead;
    int model_dead;
    env.run_instants(PAIR_RESOLUTION);
    lane_dead  = env.lane_count[COUNT_DEAD_TIME] - lane_before;
    model_dead = env.model_count(COUNT_DEAD_TIME) - model_before;
    if (lane_dead != model_dead) begin
      env.error($sformatf("%s: dead time %0d on the lane, %0d in the model", label, lane_dead,
                          model_dead));
    end
  endtask

  // A lane unlocked at the start step locks again one step later and stays
  // locked to the apply, or loses the lock again 8 instants after the relock
  // and comes back after the apply. Inside the relocked stretch the run bit is
  // clear for 4 to 7 cycles from each slot of an instant. A pulse arrives at
  // the first drain instant whose channel 3 sees the run bit clear, or at the
  // instant before, which is the only one of the two with an outcome.

  task automatic case_relock_run(int skew);
    lane_settings settings[2];
    int start;
    int relock;
    int clear_first;
    int clear_last;
    int fault;
    int back;
    int dead;
    int target;
    int lane_dead;
    string label;
    int losses = 0;
    int round = 0;
    begin_skew_case("relock_run", skew, settings);
    env.set_origin();
    for (int lost = 0; lost < 2; lost++) begin
      for (int length = RUN_CLEAR_SHORTEST; length < RUN_CLEAR_SHORTEST + INSTANT_CYCLES;
           length++) begin
        for (int slot = 0; slot < CHANNELS; slot++) begin
          round++;
          unlock_before_start(start);
          relock = env.deciding_cycle(start + INSTANT_CYCLES);
          env.quiet_until = relock;
          clear_first = relock + RUN_CLEAR_INSTANT * INSTANT_CYCLES + slot;
          clear_last = clear_first + length - 1;

          // channel 0 of the first instant whose channel 3 comes with the run bit clear
          target = env.deciding_cycle(clear_first - (CHANNELS - 1));
          if (round % 2 == 0) begin
            target -= INSTANT_CYCLES;
            losses++;
          end
          env.pulse((target - skew) / INSTANT_CYCLES - ARRIVAL_LAG - env.origin, SMALL, 0.5, 0.5);
          fault = -1;
          if (lost != 0) begin
            fault = relock + LOSS_INSTANTS * INSTANT_CYCLES + slot;
            back  = start + (DRAIN_INSTANTS + 2) * INSTANT_CYCLES;
            env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'(slot % 2),
                                     quiet_cycles: back - fault - 1});
          end

          dead = env.model_count(COUNT_DEAD_TIME);
          lane_dead = env.lane_count[COUNT_DEAD_TIME];
          env.commit(settings[round%2]);
          while (env.stimulus_cycle < clear_first - 1) env.step();
          env.request_run(1'b0);
          while (env.stimulus_cycle < clear_last) env.step();
          env.request_run(1'b1);
          label = $sformatf("drain dead time of round %0d (run clear for %0d cycles from slot %0d)",
                            round, length, slot);
          if (lost != 0) label = {label, " with the lock lost again"};
          expect_drain_dead(label, dead, relocked_dead(start, relock, fault, clear_first, clear_last
                            ));
          env.wait_idle();
          compare_round_dead(label, lane_dead, dead);
        end
      end
    end
    end_skew_case(round + round / 2);
    env.expect_model("drain losses", env.model_count(COUNT_DRAIN_LOSS), losses);
  endtask

  // A lane unlocked at the start step locks again one step later, or on the
  // last tag 0 before the apply, and stays locked, at every lane skew. Unless
  // the lane's tag 0 falls on the step cycles, the apply cuts an instant,
  // which has no outcome and no dead time. A pulse arrives in the instant that
  // holds the apply cycle, or in the one before, and in one round valid is low
  // from the apply cycle for an instant, which the cleared lane does not count
  // as a tag error. The rise of every pulse reaches the first instant after
  // the clear, which gives one more drain loss in settle.

  task automatic case_relock_apply(int skew);
    lane_settings settings[2];
    int start;
    int apply;
    int relock;
    int target;
    int dead;
    int lane_dead;
    int losses;
    bit late;
    bit earlier;
    string label;
    int round = 0;
    begin_skew_case("relock_apply", skew, settings);
    env.set_origin();
    for (int kind = 0; kind < APPLY_ROUNDS; kind++) begin
      round++;
      late = kind == APPLY_LATE_RELOCK;
      earlier = kind == APPLY_PULSE_BEFORE;
      unlock_before_start(start);
      apply = start + DRAIN_INSTANTS * INSTANT_CYCLES;
      relock = env.deciding_cycle(late ? apply - INSTANT_CYCLES : start + INSTANT_CYCLES);
      env.quiet_until = relock;
      target = env.deciding_cycle(apply - (INSTANT_CYCLES - 1)) - (earlier ? INSTANT_CYCLES : 0);
      env.pulse((target - skew) / INSTANT_CYCLES - ARRIVAL_LAG - env.origin, SMALL, 0.5, 0.5);
      if (kind == APPLY_INVALID) begin
        env.tag_faults.push_back('{cycle: apply, wrong_tag: 1'b0, quiet_cycles: INSTANT_CYCLES - 1});
      end

      dead = env.model_count(COUNT_DEAD_TIME);
      lane_dead = env.lane_count[COUNT_DEAD_TIME];
      losses = env.model_count(COUNT_DRAIN_LOSS);
      env.commit(settings[round%2]);
      label = $sformatf("drain dead time of round %0d (relock in cycle %0d of the drain)", round,
                        relock - start);
      expect_drain_dead(label, dead, relocked_dead(start, relock, -1, -1, -1));
      env.wait_idle();
      compare_round_dead(label, lane_dead, dead);
      label = $sformatf("drain losses of round %0d (pulse %0d instants before the apply)", round,
                        int'(earlier));
      env.expect_model(label, env.model_count(COUNT_DRAIN_LOSS) - losses, 1 + int'(earlier));
    end
    end_skew_case(round);
  endtask

  // A commit to an idle block, and a second one written 8 instants into its
  // drain, with the shadow changed after the first apply. The second commit
  // is refused in drain and settle and taken at the first start that finds
  // the block idle, which decides at instant I + 5, I being the first idle
  // instant. A pulse arriving at I + 4 opens a hit that finishes under the
  // first settings before the drain, one at I + 5 is a drain loss, and with no
  // pulse the block drains from I + 5.

  task automatic case_second_commit(int skew);
    lane_settings settings[2];
    lane_settings first;
    int drain;
    int idle;
    int arrival;
    int decided;
    int expected;
    int hits;
    int losses;
    int round = 0;
    begin_skew_case("second_commit", skew, settings);
    env.set_origin();
    for (int index = 0; index < SECOND_ARRIVALS; index++) begin
      for (int order = 0; order < 2; order++) begin
        round++;
        arrival = SECOND_ARRIVAL_AT[index];
        first = settings[order];
        env.run_instants(PAIR_RESOLUTION);
        hits = env.model_hits_total;
        losses = env.model_count(COUNT_DRAIN_LOSS);
        env.commit(first);
        drain = (env.decide_cycle() - skew) / INSTANT_CYCLES;
        idle = drain + DRAIN_INSTANTS + first.settle();
        if (arrival >= 0) begin
          env.pulse(idle + arrival - ARRIVAL_LAG - env.origin, SMALL, 0.5, 0.5);
        end

        env.run_until(drain + SECOND_COMMIT_INSTANT);
        env.request_commit();
        env.step();
        env.wait_apply();
        env.write_shadow(settings[1-order]);
        env.wait_drain(decided);
        expected = (arrival == SECOND_ARRIVAL_AT[0]) ? idle + arrival + first.heff() : idle + 5;
        env.expect_model($sformatf("first drain instant of the second commit in round %0d", round),
                         (decided - skew) / INSTANT_CYCLES, expected);
        env.wait_idle();
        env.expect_model($sformatf("hits of round %0d", round), env.model_hits_total - hits,
                         int'(arrival == SECOND_ARRIVAL_AT[0]));
        env.expect_model($sformatf("drain losses of round %0d", round),
                         env.model_count(COUNT_DRAIN_LOSS) - losses,
                         int'(arrival == SECOND_ARRIVAL_AT[1]));
      end
    end
    end_skew_case(0);
  endtask

  // Step cycles of the time base around one accepted sync. Before it they
  // follow grid, the cycle after the sync is a step only for a sync in phase
  // 3, and later ones come every fourth cycle from there.
  function automatic bit is_step(int at, int grid, int sync_cycle);
    if (sync_cycle < 0 || at <= sync_cycle) return env.cycle_offset(at - grid) == 0;
    if (at == sync_cycle + 1) return env.cycle_offset(sync_cycle - grid) == INSTANT_CYCLES - 1;
    return env.cycle_offset(at - sync_cycle - 1) == 0;
  endfunction

  // The first step after cycle after that can start a commit, which the step
  // of a sync never does
  function automatic int start_after(int after, int grid, int sync_cycle);
    int at = after + 1;
    while (!is_step(at, grid, sync_cycle) || (sync_cycle >= 0 && at == sync_cycle + 1)) at++;
    return at;
  endfunction

  // A drain by the time base over the 32 steps after cycle after: its apply
  // cycle, and its dead time, one for each step whose previous cycle had the
  // run bit set
  function automatic void timed_drain_by_spec(int after, int grid, int sync_cycle,
                                              int clear_first, int clear_last, output int apply,
                                              output int dead);
    int steps = 0;
    apply = -1;
    dead  = 0;
    for (int at = after + 1; steps < DRAIN_INSTANTS; at++) begin
      if (is_step(at, grid, sync_cycle)) begin
        steps++;
        dead += int'(run_set(at - 1, clear_first, clear_last));
        apply = at;
      end
    end
  endfunction

  // SYNC_VALUE of a round: the count an ordinary step would bring, the count
  // unchanged, or a jump ahead by a few thousand samples or by almost half
  // the count range, which wraps the count every second time. A load back in
  // time is left out, because kgl_lane_chk asserts that hit times increase
  // across a sync.
  function automatic longint sync_value(int kind, longint count);
    longint mask = (longint'(1) << SAMPLE_COUNT_W) - 1;
    case (kind)
      0: return (count + 1) & mask;
      1: return count;
      2: return (count + SYNC_JUMP) & mask;
      default: return (count + (longint'(1) << (SAMPLE_COUNT_W - 1)) - SYNC_JUMP) & mask;
    endcase
  endfunction

  // Cycles of one round of the sync cases, counted like the stimulus
  typedef struct {
    int write;
    int loss;
    bit wrong_tag;
    int back;
    int sync_cycle;
    int value_kind;
    int clear_first;
    int grid;
  } sync_round_t;

  // Steps through a round up to its loss and its sync: the COMMIT write, the
  // run bit clear from clear_first to the sync cycle, SYNC_VALUE written in
  // the cycle before the sync, and the lock lost until cycle back. Returns the
  // model's dead time before the loss, which ends the instants it counts.
  task automatic play_sync_round(sync_round_t plan, lane_settings next, output int dead_at_loss);
    longint count;
    longint value = -1;
    env.tag_faults.push_back('{cycle: plan.loss, wrong_tag: plan.wrong_tag,
                             quiet_cycles: plan.back - plan.loss - 1});
    dead_at_loss = -1;
    while (env.stimulus_cycle <= plan.sync_cycle || env.stimulus_cycle <= plan.loss) begin
      if (env.stimulus_cycle == plan.write) begin
        env.write_shadow(next);
        env.request_commit();
      end
      if (env.stimulus_cycle == plan.clear_first - 1) env.request_run(1'b0);
      if (env.stimulus_cycle == plan.sync_cycle - 1) begin
        count = kgl_dpi_count(env.model) + longint'(is_step(plan.sync_cycle, plan.grid, -1));
        value = sync_value(plan.value_kind, count);
        env.model_address.push_back(REG_SYNC_VALUE_LO);
        env.model_data.push_back(int'(value[31:0]));
        env.model_address.push_back(REG_SYNC_VALUE_HI);
        env.model_data.push_back(int'(value[47:32]));
      end
      if (env.stimulus_cycle == plan.sync_cycle) begin
        env.request_run(1'b1);
        env.sync_countdown = 1;
      end

      // the model counts a step that follows the loss at the end of the loss cycle
      if (env.stimulus_cycle == plan.loss) dead_at_loss = env.model_count(COUNT_DEAD_TIME);
      env.step();
      if (env.stimulus_cycle == plan.sync_cycle + 1 && kgl_dpi_count(env.model) != value) begin
        env.error($sformatf("the model did not accept the sync of cycle %0d", plan.sync_cycle));
      end
    end
  endtask

  // Plays a round of the sync cases and checks the drain against the
  // Reconfiguration rules: it covers the 32 steps after the later of the loss
  // and channel 3 of the deciding instant, counts dead time for those that
  // follow a cycle with the run bit set, and the settle follows the relock at
  // cycle back. A pulse after the settle checks the loaded count on a hit.
  task automatic sync_round(string label, sync_round_t plan, lane_settings next, int decided,
                            bit busy, int model_dead, int lane_dead);
    int dead_at_loss;
    int applies = env.model_applies.size();
    int errors = env.model_count(COUNT_TAG_ERRORS);
    int losses = env.model_count(COUNT_DRAIN_LOSS);
    int hits = env.model_hits_total;
    int apply;
    int drain_dead;
    int after = (plan.loss > decided + CHANNELS - 1) ? plan.loss : decided + CHANNELS - 1;
    play_sync_round(plan, next, dead_at_loss);
    timed_drain_by_spec(after, plan.grid, plan.sync_cycle, plan.clear_first, plan.sync_cycle,
                        apply, drain_dead);
    for (int waited = 0; waited < SETTLE_LIMIT_CYCLES && env.model_applies.size() == applies;
         waited++) begin
      env.step();
    end
    if (env.model_applies.size() == applies) begin
      env.error({"the model applied no commit in ", label});
      return;
    end
    env.expect_model({"apply cycle of ", label}, env.model_applies[$] + 1 - after, apply - after);
    env.expect_model({"drain dead time of ", label},
                     env.model_count(COUNT_DEAD_TIME) - dead_at_loss, drain_dead);
    env.wait_idle();
    env.expect_model({"dead time of ", label}, env.model_count(COUNT_DEAD_TIME) - dead_at_loss,
                     drain_dead + next.settle());
    env.expect_model({"tag errors of ", label}, env.model_count(COUNT_TAG_ERRORS) - errors, 1);
    env.expect_model({"drain losses of ", label}, env.model_count(COUNT_DRAIN_LOSS) - losses,
                     int'(busy));

    env.pulse(real'(env.instant_now() + SYNC_PULSE_AFTER) - env.origin, SMALL, 0.5, 0.5);
    env.run_instants(SYNC_PULSE_AFTER + 2 * HOLDOFF_MIN);
    compare_round_dead(label, lane_dead, model_dead);
    env.expect_model({"hits of ", label}, env.model_hits_total - hits, 1);
  endtask

  // Lines the next round up on a step: grid is that step cycle, and the
  // round's own cycles start after the next one. The dead time on both sides
  // is taken there, while the lane has no strobe on its way.
  task automatic align_sync_round(output int grid, output int base, output int model_dead,
                                  output int lane_dead);
    env.wait_sync_ready();
    env.run_instants(PAIR_RESOLUTION);
    env.wait_sync_ready();
    while (env.phase != 0) env.step();
    grid = env.stimulus_cycle - 1;
    base = grid + INSTANT_CYCLES;
    model_dead = env.model_count(COUNT_DEAD_TIME);
    lane_dead = env.lane_count[COUNT_DEAD_TIME];
  endtask

  // A locked, idle block takes a commit and loses its lock at the start step S
  // or in channel 3 of the deciding instant n, so it drains by the time base
  // from channel 3 of n. A sync is accepted in every cycle from S to 20 cycles
  // after the loss, in each phase 5, 9 or 13 cycles before S, and in each phase
  // in the middle of the drain, where the run bit is clear for 6 cycles. A busy
  // block loses its lock after it took a commit, inside the hit or in instant
  // a + Heff, with a sync in each phase 24 cycles later. Otherwise the run bit
  // is clear only in the cycle of the sync, and SYNC_VALUE changes from round
  // to round.
  task automatic case_sync_drain(int skew);
    lane_settings settings[2];
    lane_settings next;
    sync_round_t plan;
    int grid;
    int base;
    int start;
    int decided;
    int opened;
    int heff;
    int model_dead;
    int lane_dead;
    string label;
    int round = 0;
    begin_skew_case("sync_drain", skew, settings);
    env.set_origin();

    // sync after the start step
    for (int late = 0; late < 2; late++) begin
      for (int offset = 0; offset < SYNC_AFTER_LOSS + INSTANT_CYCLES + CHANNELS; offset++) begin
        align_sync_round(grid, base, model_dead, lane_dead);
        plan.write = base + 1;
        start = start_after(plan.write, grid, -1);
        decided = env.deciding_cycle(start);
        plan.loss = (late != 0) ? decided + CHANNELS - 1 : start;
        plan.sync_cycle = start + offset;
        if (plan.sync_cycle > plan.loss + SYNC_AFTER_LOSS) continue;
        round++;
        next = settings[round%2];
        plan.wrong_tag = 1'(round % 2);
        plan.back = decided + (DRAIN_INSTANTS + 2) * INSTANT_CYCLES;
        plan.value_kind = round % SYNC_VALUES;
        plan.clear_first = plan.sync_cycle;
        plan.grid = grid;
        label = $sformatf({"round %0d (loss %0d cycles after the start step, sync %0d cycles ",
                           "after the loss in phase %0d)"}, round, plan.loss - start,
                          plan.sync_cycle - plan.loss, env.cycle_offset(plan.sync_cycle - grid));
        sync_round(label, plan, next, decided, 1'b0, model_dead, lane_dead);
      end
    end

    // sync before the start step
    for (int late = 0; late < 2; late++) begin
      for (int sync_phase = 0; sync_phase < INSTANT_CYCLES; sync_phase++) begin
        for (int delay = 0; delay < SYNC_START_DELAYS; delay++) begin
          round++;
          next = settings[round%2];
          align_sync_round(grid, base, model_dead, lane_dead);
          plan.sync_cycle = base + 1 + env.cycle_offset(sync_phase - 1);
          plan.write = plan.sync_cycle + SYNC_START_DELAY[delay];
          start = start_after(plan.write, grid, plan.sync_cycle);
          decided = env.deciding_cycle(start);
          plan.loss = (late != 0) ? decided + CHANNELS - 1 : start;
          plan.wrong_tag = 1'(round % 2);
          plan.back = decided + (DRAIN_INSTANTS + 2) * INSTANT_CYCLES;
          plan.value_kind = round % SYNC_VALUES;
          plan.clear_first = plan.sync_cycle;
          plan.grid = grid;
          label = $sformatf("round %0d (sync in phase %0d, %0d cycles before the start step)",
                            round, sync_phase, start - plan.sync_cycle);
          sync_round(label, plan, next, decided, 1'b0, model_dead, lane_dead);
        end
      end
    end

    // sync in the middle of the drain
    for (int late = 0; late < 2; late++) begin
      for (int sync_phase = 0; sync_phase < INSTANT_CYCLES; sync_phase++) begin
        round++;
        next = settings[round%2];
        align_sync_round(grid, base, model_dead, lane_dead);
        plan.write = base + 1;
        start = start_after(plan.write, grid, -1);
        decided = env.deciding_cycle(start);
        plan.loss = (late != 0) ? decided + CHANNELS - 1 : start;
        plan.sync_cycle = decided + SYNC_IN_DRAIN;
        plan.sync_cycle += env.cycle_offset(grid + sync_phase - plan.sync_cycle);
        plan.wrong_tag = 1'(round % 2);
        plan.back = decided + (DRAIN_INSTANTS + 2) * INSTANT_CYCLES;
        plan.value_kind = round % SYNC_VALUES;
        plan.clear_first = plan.sync_cycle - SYNC_RUN_CLEAR + 1;
        plan.grid = grid;
        label = $sformatf("round %0d (sync in phase %0d inside the drain)", round, sync_phase);
        sync_round(label, plan, next, decided, 1'b0, model_dead, lane_dead);
      end
    end

    // a busy block, lock lost in the hit or in instant a + Heff
    for (int leaving = 0; leaving < 2; leaving++) begin
      for (int sync_phase = 0; sync_phase < INSTANT_CYCLES; sync_phase++) begin
        round++;
        next = settings[round%2];
        align_sync_round(grid, base, model_dead, lane_dead);
        env.pulse(real'(env.instant_now() + 1) - env.origin, SMALL, 0.5, 0.5);
        env.wait_instant_state(BLOCK_BUSY, opened);
        heff = kgl_dpi_heff(env.model, LANE);
        plan.write = env.stimulus_cycle;
        plan.loss = (leaving != 0) ? opened + heff * INSTANT_CYCLES + sync_phase :
            opened + (heff - BUSY_LOSS_BEFORE_END) * INSTANT_CYCLES + 1;
        plan.sync_cycle = plan.loss + SYNC_AFTER_ABANDON;
        plan.sync_cycle += env.cycle_offset(grid + sync_phase - plan.sync_cycle);
        plan.wrong_tag = 1'(round % 2);
        plan.back = plan.loss + (DRAIN_INSTANTS + 2) * INSTANT_CYCLES;
        plan.value_kind = round % SYNC_VALUES;
        plan.clear_first = plan.sync_cycle;
        plan.grid = grid;
        label = $sformatf("round %0d (busy, loss %s, sync in phase %0d)", round,
                          (leaving != 0) ? "in a + Heff" : "inside the hit", sync_phase);
        sync_round(label, plan, next, plan.loss - CHANNELS + 1, 1'b1, model_dead, lane_dead);
      end
    end
    end_skew_case(round);
  endtask

  // Channel 0 of the first instant of the model's last settle
  function automatic int last_settle_cycle();
    return last_shown(env.model_trace, BLOCK_SETTLE) - SHOW_DRAIN_SETTLE;
  endfunction

  // The cycle from which a trace last began to show a state
  function automatic int last_shown(trace_entry_t trace[$], kgl_block_state_e state);
    for (int index = trace.size() - 1; index >= 0; index--) begin
      if (trace[index].state == int'(state)) return trace[index].cycle;
    end
    return -1;
  endfunction

  // Checks the first settle cycle, the tag errors and the dead time of a
  // drain by instants from D, and the lane's dead time of the round. A
  // negative dead_expected leaves the dead time to the lane comparison.
  task automatic check_clear_round(string label, int first, int settle_expected, int errors,
                                   int errors_expected, int dead, int dead_expected, int lane_dead,
                                   int late);
    env.expect_model({"first settle cycle of ", label}, last_settle_cycle() - first,
                     settle_expected - first);
    env.expect_model({"tag errors of ", label}, env.model_count(COUNT_TAG_ERRORS) - errors,
                     errors_expected);
    if (dead_expected >= 0) begin
      env.expect_model({"dead time of ", label}, env.model_count(COUNT_DEAD_TIME) - dead,
                       dead_expected);
    end
    env.run_until(int'(env.origin) + late + 2 * HOLDOFF_MIN);
    env.wait_idle();
    compare_round_dead(label, lane_dead, dead);
  endtask

  // First tag 0 of the lane at or after cycle at, with its samples held back
  // by shift cycles against the drain's first instant, which starts in first
  function automatic int tag_zero_from(int at, int first, int shift);
    return at + env.cycle_offset(first + shift - at);
  endfunction

  // A drain by instants from D loses its lock in instant D + 8 and locks again
  // 1 to 3 cycles out of phase, on the last tag 0 before t0(D) + 128 or one
  // instant earlier, so the clear drops the instant the lane is in. A tag
  // error comes in slot 1, 2 or 3 of that instant, before or after the clear:
  // valid low, or a wrong tag in slots 1 and 2. Only an error before the clear
  // counts, and the settle starts at the first tag 0 after it. A pulse
  // arrives after the settle.

  task automatic case_clear_tag_error(int skew);
    lane_settings settings[2];
    lane_settings next;
    int first;
    int fault;
    int relock;
    int dropped;
    int error_cycle;
    int relock_instant;
    int late;
    int counted;
    int errors;
    int dead;
    int lane_dead;
    int settle_expected;
    int dead_expected;
    string label;
    int tag_errors = 0;
    int round = 0;
    begin_skew_case("clear_tag_error", skew, settings);
    env.set_origin();
    for (int shift = 1; shift < INSTANT_CYCLES; shift++) begin
      for (int early = 0; early < 2; early++) begin
        for (int slot = 1; slot < CHANNELS; slot++) begin
          for (int wrong = 0; wrong < 2; wrong++) begin
            // a wrong tag in slot 3 would be a valid tag 0
            if (wrong != 0 && slot == CHANNELS - 1) continue;
            round++;
            next = settings[round%2];
            env.run_instants(PAIR_RESOLUTION);
            errors = env.model_count(COUNT_TAG_ERRORS);
            env.commit(next);
            env.wait_drain(first);
            dead = env.model_count(COUNT_DEAD_TIME) - 1;
            lane_dead = env.lane_count[COUNT_DEAD_TIME];

            fault = first + LOSS_INSTANTS * INSTANT_CYCLES + round % CHANNELS;
            dropped = first + CLEAR_CYCLE - INSTANT_CYCLES + shift;
            relock = dropped - early * INSTANT_CYCLES;
            error_cycle = dropped + slot;
            env.slip(fault + 1, shift);
            env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'b0,
                                     quiet_cycles: relock - fault - 1});
            env.tag_faults.push_back('{cycle: error_cycle, wrong_tag: 1'(wrong), quiet_cycles: 0});
            relock_instant = (relock - env.skew - shift) / INSTANT_CYCLES - int'(env.origin);
            late = relock_instant + next.settle() + CLEAR_LATE_PULSE;
            env.pulse(late - ARRIVAL_LAG, SMALL, 0.5, 0.5);
            env.wait_idle();

            // steps while unlocked up to the relock and at most t0(D) + 124,
            // and the drain instant before the dropped one
            label = $sformatf("round %0d (relock %0d cycles before the clear, %s in slot %0d)",
                              round, first + CLEAR_CYCLE - relock, (wrong != 0) ? "wrong tag" :
                                  "valid low", slot);
            counted = (relock < first + CLEAR_CYCLE - INSTANT_CYCLES) ? relock :
                first + CLEAR_CYCLE - INSTANT_CYCLES;
            dead_expected = LOSS_INSTANTS + env.steps_within(fault, counted) + early +
                next.settle();
            settle_expected = tag_zero_from(first + CLEAR_CYCLE, first, shift);
            tag_errors += 1 + int'(error_cycle < first + CLEAR_CYCLE);
            check_clear_round(label, first, settle_expected, errors,
                              1 + int'(error_cycle < first + CLEAR_CYCLE), dead, dead_expected,
                              lane_dead, late);
          end
        end
      end
    end
    end_skew_case(tag_errors);
  endtask

  // A drain by instants from D loses its lock in instant D + 8, locks again 0
  // to 3 cycles out of phase 16 or 29 instants into the drain, and loses the
  // lock again in slot 1, 2 or 3 of its first instant after the relock or of
  // its last drain instant. The samples come back at the next tag 0, or after
  // the clear. Dead time counts the drain instants received and the steps up
  // to t0(D) + 124 while unlocked, and the settle starts at the first tag 0
  // from t0(D) + 128 on. A pulse arrives after the settle.

  task automatic case_relock_lost(int skew);
    lane_settings settings[2];
    lane_settings next;
    int first;
    int fault;
    int relock;
    int broken;
    int second;
    int back;
    int again;
    int last_counted;
    int instants;
    int steps;
    int relock_instant;
    int late;
    int errors;
    int dead;
    int lane_dead;
    int settle_expected;
    string label;
    int round = 0;
    begin_skew_case("relock_lost", skew, settings);
    env.set_origin();
    for (int shift = 0; shift < INSTANT_CYCLES; shift++) begin
      foreach (LOST_RELOCK_INSTANTS[relock_index]) begin
        for (int last = 0; last < 2; last++) begin
          for (int slot = 1; slot < CHANNELS; slot++) begin
            for (int after_clear = 0; after_clear < 2; after_clear++) begin
              round++;
              next = settings[round%2];
              env.run_instants(PAIR_RESOLUTION);
              errors = env.model_count(COUNT_TAG_ERRORS);
              env.commit(next);
              env.wait_drain(first);
              dead = env.model_count(COUNT_DEAD_TIME) - 1;
              lane_dead = env.lane_count[COUNT_DEAD_TIME];

              // the instant broken by the second loss, the first one or the last
              // whose channel 3 comes by t0(D) + 127
              last_counted = first + CLEAR_CYCLE - INSTANT_CYCLES;
              fault = first + LOSS_INSTANTS * INSTANT_CYCLES + round % CHANNELS;
              relock = first + LOST_RELOCK_INSTANTS[relock_index] * INSTANT_CYCLES + shift;
              broken = (last != 0) ? relock + (last_counted - relock) / INSTANT_CYCLES *
                  INSTANT_CYCLES : relock;
              second = broken + slot;
              back = (after_clear != 0) ? first + CLEAR_CYCLE + INSTANT_CYCLES : second + 1;
              again = tag_zero_from(back, first, shift);
              env.slip(fault + 1, shift);
              env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'b0,
                                       quiet_cycles: relock - fault - 1});
              env.tag_faults.push_back('{cycle: second, wrong_tag: 1'(slot % 2),
                                       quiet_cycles: back - second - 1});
              relock_instant = (again - env.skew - shift) / INSTANT_CYCLES - int'(env.origin);
              late = relock_instant + next.settle() + CLEAR_LATE_PULSE;
              env.pulse(late - ARRIVAL_LAG, SMALL, 0.5, 0.5);
              env.wait_idle();

              // drain instants before each loss and after the second relock
              instants = LOSS_INSTANTS + (broken - relock) / INSTANT_CYCLES;
              if (again <= last_counted) instants += (last_counted - again) / INSTANT_CYCLES + 1;
              steps = env.steps_within(fault, relock) +
                  env.steps_within(second, (again < last_counted) ? again : last_counted);
              settle_expected = tag_zero_from(
                  (again > first + CLEAR_CYCLE) ? again : first + CLEAR_CYCLE, first, shift);
              label = $sformatf({"round %0d (relock %0d cycles into the drain, lost again in ",
                                 "slot %0d of instant %0d after it, back in cycle %0d)"}, round,
                                relock - first, slot, (broken - relock) / INSTANT_CYCLES,
                                again - first);
              check_clear_round(label, first, settle_expected, errors, 2, dead,
                                instants + steps + next.settle(), lane_dead, late);
            end
          end
        end
      end
    end
    end_skew_case(2 * round);
  endtask

  // The clear of a drain by instants from D meets the sample of t0(D) + 128
  // before the lock check. A lane that kept its lock, or that lost it in
  // instant D + 8 and locked again in phase on the last tag 0 before that
  // cycle or one instant earlier, finds a valid tag 0, valid low, a wrong tag
  // or its samples held back 1 to 3 cycles there. It settles from that tag 0
  // or waits for the next one without a tag error. A lane that locked again
  // 1 to 3 cycles out of phase, on the last tag 0 before the clear or one
  // instant earlier, has its samples moved back into phase there, so it drops
  // its instant on a valid tag 0 that starts the settle. A pulse arrives in
  // the last instant that starts before the clear, or none does, and one more
  // after the settle.

  task automatic case_clear_sample(int skew);
    lane_settings settings[2];
    lane_settings next;
    int first;
    int clear;
    int fault;
    int relock;
    int kinds;
    int last_instant;
    int late;
    int counted;
    int instants;
    int errors;
    int lane_errors;
    int dead;
    int lane_dead;
    int settle_expected;
    int dead_expected;
    int lane_settle;
    int model_settle;
    string label;
    string sample_name;
    int lost_rounds = 0;
    int round = 0;
    begin_skew_case("clear_sample", skew, settings);
    env.set_origin();
    for (int lost = 0; lost < 2; lost++) begin
      for (int shift = 0; shift < INSTANT_CYCLES; shift++) begin
        for (int early = 0; early < 2; early++) begin
          if (lost == 0 && (shift != 0 || early != 0)) continue;
          kinds = (shift == 0) ? CLEAR_SAMPLE_KINDS : 1;
          for (int kind = 0; kind < kinds; kind++) begin
            for (int pulse = 0; pulse < 2; pulse++) begin
              round++;
              lost_rounds += lost;
              next = settings[round%2];
              env.run_instants(PAIR_RESOLUTION);
              errors = env.model_count(COUNT_TAG_ERRORS);
              lane_errors = env.lane_count[COUNT_TAG_ERRORS];
              env.commit(next);
              env.wait_drain(first);
              dead = env.model_count(COUNT_DEAD_TIME) - 1;
              lane_dead = env.lane_count[COUNT_DEAD_TIME];
              clear = first + CLEAR_CYCLE;
              last_instant = (clear - INSTANT_CYCLES - env.skew) / INSTANT_CYCLES -
                  int'(env.origin);

              // valid low from the fault to the relock, with the slip inside the gap
              relock = clear - (early + 1) * INSTANT_CYCLES + shift;
              if (lost != 0) begin
                fault = first + LOSS_INSTANTS * INSTANT_CYCLES + round % CHANNELS;
                if (shift != 0) env.slip(fault + 1, shift);
                env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'b0,
                                         quiet_cycles: relock - fault - 1});
              end

              // the sample of the clear
              settle_expected = clear;
              if (kind == 0) begin
                if (shift != 0) env.skip(clear, shift);
                sample_name = "tag 0";
              end else if (kind < CLEAR_FIRST_HOLD) begin
                env.tag_faults.push_back('{cycle: clear, wrong_tag: 1'(kind - 1), quiet_cycles: 0});
                settle_expected = clear + INSTANT_CYCLES;
                sample_name = (kind > 1) ? "wrong tag" : "valid low";
              end else begin
                env.slip(clear, kind - CLEAR_FIRST_HOLD + 1);
                settle_expected = clear + kind - CLEAR_FIRST_HOLD + 1;
                sample_name = $sformatf("held %0d", kind - CLEAR_FIRST_HOLD + 1);
              end
              if (pulse != 0) env.pulse(last_instant - ARRIVAL_LAG, SMALL, 0.5, 0.5);
              late = last_instant + 1 + next.settle() + CLEAR_LATE_PULSE;
              env.pulse(late - ARRIVAL_LAG, SMALL, 0.5, 0.5);
              env.wait_idle();

              // the drain instants received, and the steps while unlocked up
              // to the relock and at most t0(D) + 124
              if (lost != 0) begin
                counted = (relock < clear - INSTANT_CYCLES) ? relock : clear - INSTANT_CYCLES;
                instants = (clear - relock) / INSTANT_CYCLES;
                dead_expected = LOSS_INSTANTS + env.steps_within(fault, counted) + instants;
                label = $sformatf("round %0d (relock %0d cycles before the clear, %s, pulse %0d)",
                                  round, clear - relock, sample_name, pulse);
              end else begin
                dead_expected = DRAIN_INSTANTS;
                label = $sformatf("round %0d (lock kept, %s, pulse %0d)", round, sample_name,
                                  pulse);
              end
              dead_expected = (pulse != 0) ? -1 : dead_expected + next.settle();
              check_clear_round(label, first, settle_expected, errors, lost, dead, dead_expected,
                                lane_dead, late);

              // the state trace of the case is compared at its end, and a late
              // settle or an extra tag error is named here with its round
              compare_round_errors(label, lane_errors, errors);
              lane_settle  = last_shown(env.lane_trace, BLOCK_SETTLE);
              model_settle = last_shown(env.model_trace, BLOCK_SETTLE);
              if (lane_settle != model_settle) begin
                env.error($sformatf("%s: settle shown from cycle %0d on the lane, %0d in the model",
                                    label, lane_settle - first, model_settle - first));
              end
            end
          end
        end
      end
    end
    end_skew_case(lost_rounds);
  endtask

  // Overrange codes, 0 or full scale by channel and round, on the channels of
  // mask in the lane instant whose channel 0 comes in cycle first. Returns how
  // many codes were placed.
  function automatic int overrange_instant(int first, int mask, int round);
    int placed = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (mask[c]) begin
        env.forced_code[first+c] = ((c + round) % 2 != 0) ? env.code_max : 0;
        placed++;
      end
    end
    return placed;
  endfunction

  function automatic void overrange_cycles(int first, int last, int round);
    for (int at = first; at <= last; at++) begin
      env.forced_code[at] = ((at + round) % 2 != 0) ? env.code_max : 0;
    end
  endfunction

  // count channels from channel first, wrapping
  function automatic int channel_mask(int count, int first);
    int mask = 0;
    for (int index = 0; index < count; index++) mask |= 1 << ((first + index) % CHANNELS);
    return mask;
  endfunction

  // OVERRANGE of one round: the model against the codes of completed instants,
  // then the lane against the model once its strobes are in
  task automatic check_overrange(string label, int model_before, int lane_before, int expected);
    int model_delta;
    int lane_delta;
    env.run_instants(PAIR_RESOLUTION);
    model_delta = env.model_count(COUNT_OVERRANGE) - model_before;
    lane_delta  = env.lane_count[COUNT_OVERRANGE] - lane_before;
    env.expect_model({"overrange count of ", label}, model_delta, expected);
    if (lane_delta != model_delta) begin
      env.error($sformatf("%s: overrange count %0d on the lane, %0d in the model", label,
                          lane_delta, model_delta));
    end
  endtask

  // Overrange codes in every kind of instant and outside them, with channel 3
  // at gain 0, so that its codes leave the filters alone:
  // - samples of the disabled block, before the enable and after a disabling commit
  // - completed idle instants with 1 to 4 channels overrange, one with the run bit clear
  // - channel 3 overrange at a - 1, a, p and p + 1 of a hit, for its flag
  // - an instant abandoned by a tag error in each slot, with the samples
  //   going on unlocked or held invalid, idle or inside a hit
  // - drain instants, a drain instant lost to a tag error and the unlocked
  //   gap, and the instant dropped by the clear at t0(D) + 128 of a lane that
  //   locked again 1 to 3 cycles out of phase
  // - drain and settle instants with the lock kept

  task automatic case_overrange_codes(int skew);
    string options[$] = '{"rate=0", "sigma=0", $sformatf("skew.0=%0d", skew)};
    lane_settings settings[2];
    lane_settings off;
    lane_settings next;
    int pick;
    int offset;
    int first;
    int at;
    int broken;
    int fault;
    int quiet_cycles;
    int relock;
    int dropped;
    int settle;
    int expected;
    int expected_flag;
    int model_before;
    int lane_before;
    int errors;
    int hits;
    int flags;
    longint arrival_count;
    string label;
    int round = 0;
    env.begin_case($sformatf("overrange_codes_%0d", skew), SEED_FLAGS, "iso_sweep", options);
    env.lock_gap = 1'b0;
    settings[0] = env.base_settings();
    settings[0].baseline(0);
    settings[0].channel(CHANNELS - 1, env.pedestal[CHANNELS-1], 0, INV_TAU_MATCHED, 0,
                        DEFAULT_THRESHOLD);
    settings[1] = settings[0].copy();
    settings[1].windows(24, 8, 8, 2);
    off = settings[0].copy();
    off.control(1'b0, 1'b0, 1'b0, 1'b0);
    pick = settings[0].field(BLK_WINDOWS, 24, 6) + settings[0].field(BLK_WINDOWS, 16, 6);
    errors = env.model_count(COUNT_TAG_ERRORS);

    // disabled from reset, through the walk load
    overrange_cycles(env.stimulus_cycle, env.stimulus_cycle + OVERRANGE_DISABLED_CYCLES - 1, round);
    env.start(settings[0]);
    check_overrange("samples before the enable", 0, 0, 0);

    // completed idle instants, the last with the run bit clear
    for (int count = 1; count <= CHANNELS; count++) begin
      for (int code = 0; code < 2; code++) begin
        round++;
        model_before = env.model_count(COUNT_OVERRANGE);
        lane_before = env.lane_count[COUNT_OVERRANGE];
        at = env.deciding_cycle(env.stimulus_cycle + INSTANT_CYCLES);
        expected = overrange_instant(at, channel_mask(count, round), code);
        if (count == CHANNELS && code != 0) env.request_run(1'b0);
        env.run_instants(PAIR_SPACING);
        env.request_run(1'b1);
        env.wait_idle();
        label = $sformatf("round %0d (%0d channels of an idle instant)", round, count);
        if (count == CHANNELS && code != 0) label = {label, " with the run bit clear"};
        check_overrange(label, model_before, lane_before, expected);
      end
    end

    // the hit flag covers a to p = a + G + L
    for (int place = 0; place < 4; place++) begin
      round++;
      model_before = env.model_count(COUNT_OVERRANGE);
      lane_before = env.lane_count[COUNT_OVERRANGE];
      hits = env.model_hits_total;
      env.set_origin();
      env.pulse(0, SMALL, 0.5, 0.5);
      at = (int'(env.origin) + ARRIVAL_LAG) * INSTANT_CYCLES + env.skew;
      offset = (place < 2) ? place - 1 : pick + place - 2;
      expected = overrange_instant(at + offset * INSTANT_CYCLES, channel_mask(1, CHANNELS - 1), round);
      expected_flag = int'(offset >= 0 && offset <= pick);
      label = $sformatf("round %0d (channel 3 overrange at a %s %0d)", round,
                        (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset);

      // the model's hit, read as it is made, while no other one is unmatched
      arrival_count = -1;
      for (int waited = 0; waited < PAIR_SPACING * INSTANT_CYCLES; waited++) begin
        env.step();
        if (env.stimulus_cycle - 1 == at) arrival_count = env.previous_count;
        if (env.model_hits_total != hits) break;
      end
      if (env.model_hits_total - hits != 1 || env.model_hits_seen != 1) begin
        env.error({"no lone model hit in ", label});
      end else begin
        flags = kgl_dpi_hit_flags(env.model, LANE);
        env.expect_model({"arrival count of ", label}, int'(kgl_dpi_hit_arrival(
                         env.model, LANE) - arrival_count), 0);
        env.expect_model({"overrange flag of ", label}, (flags >> 1) & 1, expected_flag);
      end
      env.run_instants(PAIR_SPACING);
      env.wait_idle();
      check_overrange(label, model_before, lane_before, expected);
    end

    // an instant abandoned by a tag error in each slot, with the samples going
    // on unlocked or held invalid, and the instants before and after it
    for (int slot = 0; slot < CHANNELS; slot++) begin
      for (int gap = 0; gap < 2; gap++) begin
        round++;
        model_before = env.model_count(COUNT_OVERRANGE);
        lane_before = env.lane_count[COUNT_OVERRANGE];
        env.set_origin();
        if ((slot + gap) % 2 != 0) env.pulse(0, SMALL, 0.5, 0.5);
        broken = (int'(env.origin) + OVERRANGE_BREAK_INSTANT) * INSTANT_CYCLES + env.skew;
        fault = broken + slot;
        quiet_cycles = (gap != 0) ? LOCK_GAP_CYCLES : 0;
        env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'(gap == 0),
                                 quiet_cycles: quiet_cycles});
        // An idle block gets the codes of the instant before the error on
        // channel 3, so they open no hit there.
        expected = overrange_instant(broken - INSTANT_CYCLES, ((slot + gap) % 2 != 0) ?
                                     channel_mask(2, slot) : channel_mask(1, CHANNELS - 1), round);
        void'(overrange_instant(broken, channel_mask(CHANNELS, 0), round));
        if (gap != 0) overrange_cycles(fault + 1, fault + quiet_cycles, round);
        relock = env.deciding_cycle(fault + 1 + quiet_cycles);
        expected += overrange_instant(relock + INSTANT_CYCLES, channel_mask(1, slot), round);
        env.run_until(int'(env.origin) + OVERRANGE_BREAK_INSTANT + PAIR_RESOLUTION);
        env.wait_idle();
        label = $sformatf("round %0d (%s in slot %0d)", round, (gap != 0) ? "valid low" :
                              "wrong tag", slot);
        if ((slot + gap) % 2 != 0) label = {label, " with a hit open"};
        check_overrange(label, model_before, lane_before, expected);
      end
    end

    // A drain by instants from D loses its lock in instant D + 8 and locks again
    // 1 to 3 cycles out of phase, on the last tag 0 before t0(D) + 128 or one
    // instant earlier. The clear drops the instant it is in, and the lane
    // settles from its next tag 0.
    for (int shift = 1; shift < INSTANT_CYCLES; shift++) begin
      for (int early = 0; early < 2; early++) begin
        round++;
        next = settings[round%2];
        env.run_instants(PAIR_RESOLUTION);
        model_before = env.model_count(COUNT_OVERRANGE);
        lane_before = env.lane_count[COUNT_OVERRANGE];
        env.commit(next);
        env.wait_drain(first);
        expected = overrange_instant(first + 2 * INSTANT_CYCLES, channel_mask(3, round), round);
        broken = first + LOSS_INSTANTS * INSTANT_CYCLES;
        fault = broken + round % CHANNELS;
        dropped = first + CLEAR_CYCLE - INSTANT_CYCLES + shift;
        relock = dropped - early * INSTANT_CYCLES;
        settle = dropped + INSTANT_CYCLES;
        env.slip(fault + 1, shift);
        env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'b0, quiet_cycles: relock - fault - 1});
        void'(overrange_instant(broken, channel_mask(CHANNELS, 0), round));
        overrange_cycles(fault + 1, fault + 2 * INSTANT_CYCLES, round);
        if (early != 0) expected += overrange_instant(relock, channel_mask(2, round), round);
        void'(overrange_instant(dropped, channel_mask(CHANNELS, 0), round));
        expected += overrange_instant(settle + INSTANT_CYCLES, channel_mask(1, round), round);
        env.wait_idle();
        label = $sformatf("round %0d (relock %0d cycles before the clear)", round,
                          first + CLEAR_CYCLE - relock);
        check_overrange(label, model_before, lane_before, expected);
      end
    end

    // drain and settle with the lock kept
    round++;
    env.run_instants(PAIR_RESOLUTION);
    model_before = env.model_count(COUNT_OVERRANGE);
    lane_before = env.lane_count[COUNT_OVERRANGE];
    env.commit(settings[round%2]);
    env.wait_drain(first);
    expected = overrange_instant(first + INSTANT_CYCLES, channel_mask(1, round), round);
    expected += overrange_instant(first + CLEAR_CYCLE - INSTANT_CYCLES, channel_mask(CHANNELS, 0), round);
    expected += overrange_instant(first + CLEAR_CYCLE + 3 * INSTANT_CYCLES, channel_mask(2, round),
                                  round);
    env.wait_idle();
    check_overrange($sformatf("round %0d (drain and settle)", round), model_before, lane_before,
                    expected);

    // a disabling commit drains by instants, then the samples are ignored
    round++;
    env.run_instants(PAIR_RESOLUTION);
    model_before = env.model_count(COUNT_OVERRANGE);
    lane_before = env.lane_count[COUNT_OVERRANGE];
    env.commit(off);
    env.wait_drain(first);
    expected = overrange_instant(first + 5 * INSTANT_CYCLES, channel_mask(3, round), round);
    expected += overrange_instant(first + CLEAR_CYCLE - INSTANT_CYCLES, channel_mask(1, round),
                                  round);
    overrange_cycles(first + CLEAR_CYCLE, first + CLEAR_CYCLE + OVERRANGE_DISABLED_CYCLES - 1,
                     round);
    env.wait_state(BLOCK_DISABLED);
    env.run_instants(OVERRANGE_DISABLED_CYCLES / INSTANT_CYCLES);
    check_overrange($sformatf("round %0d (disabling drain, then disabled)", round), model_before,
                    lane_before, expected);

    // enabled again, with the samples of its drain by the time base ignored
    round++;
    model_before = env.model_count(COUNT_OVERRANGE);
    lane_before = env.lane_count[COUNT_OVERRANGE];
    overrange_cycles(env.stimulus_cycle, env.stimulus_cycle + OVERRANGE_DISABLED_CYCLES - 1, round);
    env.commit(settings[0]);
    env.wait_idle();
    check_overrange($sformatf("round %0d (enabling drain)", round), model_before, lane_before, 0);

    // a pulse after it all
    env.set_origin();
    env.pulse(0, SMALL, 0.5, 0.5);
    env.run_until(int'(env.origin) + PAIR_SPACING);
    env.finish_case();
    env.lock_gap = 1'b1;
    env.expect_model("tag errors", env.model_count(COUNT_TAG_ERRORS) - errors,
                     2 * CHANNELS + 2 * (INSTANT_CYCLES - 1));
  endtask

  // Every arrival has one outcome, so without rejection this sum counts arrivals
  function automatic int model_outcomes();
    return env.model_hits_total + env.model_count(COUNT_PILEUP) +
        env.model_count(COUNT_DRAIN_LOSS) + env.model_count(COUNT_NO_TIME);
  endfunction

  // Pairs whose second pulse starts m - 4 to m + 4 instants after the first, where
  // the end of the first response's MWD window used to hide the second edge

  task automatic case_pairs_m(bit double_mwd);
    string options[$] = '{"rate=0"};
    lane_settings settings;
    int span;
    int pairs = 0;
    int outcomes = 0;
    env.begin_case(double_mwd ? "pairs_m_double" : "pairs_m_single", SEED_PAIRS, "iso_sweep",
                   options);
    settings = env.base_settings();
    settings.control(1'b1, double_mwd, 1'b0, 1'b0);
    if (double_mwd) settings.windows(16, 8, 16, 4);
    span = settings.span();
    env.start(settings);
    env.set_origin();
    for (int ratio = 0; ratio < RATIOS; ratio++) begin
      for (int offset = span - 4; offset <= span + 4; offset++) begin
        env.pulse(pairs * PAIR_SPACING, PAIR_FIRST[ratio], 0.3, 0.6);
        env.pulse(pairs * PAIR_SPACING + offset, PAIR_SECOND[ratio], 0.7, 0.4);
        pairs++;
      end
    end
    for (int pair = 0; pair < pairs; pair++) begin
      env.run_until(int'(env.origin) + (pair + 1) * PAIR_SPACING);
      env.expect_model($sformatf("outcome count of pair %0d", pair), model_outcomes() - outcomes,
                       2);
      outcomes = model_outcomes();
    end
    env.finish_case();
    env.expect_model("outcome count", model_outcomes(), 2 * pairs);
  endtask

  // Pairs closer than R at four phases of the sample clock. The smallest spacing
  // from which every pair gives two arrivals is printed, not checked.

  task automatic case_pair_spacing();
    string options[$] = '{"rate=0"};
    lane_settings settings;
    int pairs = 0;
    int outcomes = 0;
    int two[RATIOS][PAIR_RESOLUTION+1];
    int smallest;
    string resolved;
    foreach (two[ratio, spacing]) two[ratio][spacing] = 0;
    env.begin_case("pair_spacing", SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    env.start(settings);
    env.set_origin();
    for (int ratio = 0; ratio < RATIOS; ratio++) begin
      for (int spacing = CLOSEST_PAIR; spacing <= PAIR_RESOLUTION; spacing++) begin
        for (int slot = 0; slot < PAIR_PHASES; slot++) begin
          env.pulse(pairs * PAIR_SPACING + real'(slot) / PAIR_PHASES, PAIR_FIRST[ratio], 0.3, 0.6);
          env.pulse(pairs * PAIR_SPACING + real'(slot) / PAIR_PHASES + spacing, PAIR_SECOND[ratio],
                    0.7, 0.4);
          pairs++;
        end
      end
    end
    pairs = 0;
    for (int ratio = 0; ratio < RATIOS; ratio++) begin
      for (int spacing = CLOSEST_PAIR; spacing <= PAIR_RESOLUTION; spacing++) begin
        for (int slot = 0; slot < PAIR_PHASES; slot++) begin
          pairs++;
          env.run_until(int'(env.origin) + pairs * PAIR_SPACING);
          if (model_outcomes() - outcomes == 2) two[ratio][spacing]++;
          outcomes = model_outcomes();
        end
      end
    end
    env.finish_case();

    for (int ratio = 0; ratio < RATIOS; ratio++) begin
      smallest = PAIR_RESOLUTION + 1;
      resolved = "";
      for (int spacing = PAIR_RESOLUTION; spacing >= CLOSEST_PAIR; spacing--) begin
        if (two[ratio][spacing] != PAIR_PHASES) break;
        smallest = spacing;
      end
      for (int spacing = CLOSEST_PAIR; spacing <= PAIR_RESOLUTION; spacing++) begin
        resolved = {resolved, $sformatf(" %0d:%0d/%0d", spacing, two[ratio][spacing], PAIR_PHASES)};
      end
      $display("%-36s %14s %14s  figure (pairs with two arrivals at each spacing:%s)",
               $sformatf("pairs resolved from, %s (instants)", PAIR_RATIO[ratio]),
               (smallest > PAIR_RESOLUTION) ? "none" : $sformatf("%0d", smallest), "-", resolved);
    end
  endtask

  // The negative lobe of isolated double-MWD responses gives no second arrival

  task automatic case_double_lobe(int m1, int m2);
    string options[$] = '{"rate=0"};
    lane_settings settings;
    int pulses = 9;
    env.begin_case($sformatf("double_lobe_%0d_%0d", m1, m2), SEED_PAIRS, "iso_sweep", options);
    settings = env.base_settings();
    settings.control(1'b1, 1'b1, 1'b0, 1'b0);
    settings.windows(m1, m2, 16, 4);
    env.start(settings);
    env.set_origin();
    for (int index = 0; index < pulses; index++) begin
      env.pulse(index * PAIR_SPACING, 0.1 * (index + 1), 0.2 + 0.07 * index, 0.7 - 0.05 * index);
    end
    env.run_until(int'(env.origin) + pulses * PAIR_SPACING);
    env.finish_case();
    env.expect_model("hits", env.model_hits_total, pulses);
    env.expect_model("pile-up count", env.model_count(COUNT_PILEUP), 0);
  endtask

  // A second edge inside the first hit's CFT delay, 2 instants after it up to d - 1

  task automatic case_pileup_delay(int delay);
    string options[$] = '{"rate=0"};
    lane_settings settings;
    int pairs = 0;
    int timed;
    env.begin_case($sformatf("pileup_cft_delay_%0d", delay), SEED_PILEUP, "iso_sweep", options);
    settings = env.base_settings();
    settings.cft(delay, DEFAULT_FRACTION, SAMPLE_WIDTH);
    env.start(settings);
    env.set_origin();
    for (int ratio = 0; ratio < RATIOS; ratio++) begin
      for (int spacing = 2; spacing < delay; spacing++) begin
        env.pulse(pairs * PAIR_SPACING, PAIR_FIRST[ratio], 0.4, 0.4);
        env.pulse(pairs * PAIR_SPACING + spacing, PAIR_SECOND[ratio], 0.6, 0.7);
        pairs++;
      end
    end
    env.run_until(int'(env.origin) + pairs * PAIR_SPACING);
    env.finish_case();
    timed = env.model_hits_total + env.model_count(COUNT_NO_TIME);
    env.expect_model("hits plus no-time drops", timed, pairs);
    if (delay == PAIR_RESOLUTION) begin
      env.expect_model("second edge seen", int'(env.model_count(COUNT_PILEUP) > 0), 1);
    end
  endtask

  // Stuck flags: channel 1 enters the stuck state 2 instants before to 2 after
  // the arrival, then channel 3 is stuck with the largest energy of its hits

  task automatic case_flags_stuck();
    string options[$] = '{"rate=0"};
    lane_settings settings;
    int base;
    env.begin_case("flags_stuck", SEED_FLAGS, "iso_sweep", options);
    settings = env.base_settings();
    settings.stuck_limit(STUCK_LIMIT);
    env.start(settings);
    env.set_origin();
    for (int index = 0; index < STUCK_RUNS; index++) begin
      base = index * PAIR_SPACING;
      env.stuck(1, base + index - 1 - STUCK_LIMIT, base + 30, env.pedestal[1]);
      env.pulse(base, SMALL, 0.2, 0.8);
    end
    for (int index = STUCK_RUNS; index < STUCK_RUNS + 2; index++) begin
      base = index * PAIR_SPACING;
      env.stuck(3, base - 40, base + 20, env.pedestal[3] + 300);
      env.pulse(base, SMALL, 0.8, 0.8);
    end
    env.run_until(int'(env.origin) + (STUCK_RUNS + 2) * PAIR_SPACING);
    env.finish_case();
    env.expect_model("hits with the stuck flag present", int'(env.flag_hits[2] > 0), 1);
    env.expect_model("hits without it present", int'(env.model_hits_total > env.flag_hits[2]), 1);
  endtask

  // Overrange flags: a dip to code 0 on channel 0 ends around the arrival, or
  // starts around the energy pick p = a + G + L

  task automatic case_flags_overrange();
    string options[$] = '{"rate=0"};
    lane_settings settings;
    int pick;
    int base;
    env.begin_case("flags_overrange", SEED_FLAGS, "iso_sweep", options);
    settings = env.base_settings();
    pick = settings.field(BLK_WINDOWS, 24, 6) + settings.field(BLK_WINDOWS, 16, 6);
    env.start(settings);
    env.set_origin();
    for (int index = 0; index < OVERRANGE_RUNS; index++) begin
      base = index * PAIR_SPACING;
      env.pulse(base - 16 + index, OVERRANGE_DIP, 0.0, 0.0);
      env.pulse(base, SMALL, 0.8, 0.6);
    end
    for (int index = 0; index < OVERRANGE_RUNS; index++) begin
      base = (OVERRANGE_RUNS + index) * PAIR_SPACING;
      env.pulse(base, SMALL, 0.8, 0.6);
      env.pulse(base + pick - 2 + index, OVERRANGE_DIP, 0.0, 0.0);
    end
    env.run_until(int'(env.origin) + 2 * OVERRANGE_RUNS * PAIR_SPACING);
    env.finish_case();
    env.expect_model("hits with the overrange flag present", int'(env.flag_hits[1] > 0), 1);
    env.expect_model("hits without it present", int'(env.model_hits_total > env.flag_hits[1]), 1);
  endtask

  // The first hits after each of three resets, with a channel held at its
  // pedestal from the lock, so it is stuck when settle ends, and a saturating pulse

  task automatic case_flags_after_reset();
    string options[$] = '{"rate=0"};
    lane_settings settings;
    int first;
    env.begin_case("flags_after_reset", SEED_FLAGS, "iso_sweep", options);
    settings = env.base_settings();
    settings.stuck_limit(STUCK_LIMIT);
    env.load_walk(1'b1);
    for (int round = 0; round < RESET_ROUNDS; round++) begin
      if (round > 0) env.reset(1'b1);
      env.set_origin();
      env.stuck(round + 1, -ORIGIN_MARGIN, 900, env.pedestal[round+1]);
      env.enable(settings);
      first = env.instant_now() + 1 - int'(env.origin);
      env.pulse(first, SATURATING, 0.0, 0.0);
      env.pulse(first + PAIR_SPACING, SMALL, 0.5, 0.5);
      env.run_until(int'(env.origin) + first + 2 * PAIR_SPACING);
    end
    env.finish_case();
    env.expect_model("hits", env.model_hits_total, 2 * RESET_ROUNDS);
    env.expect_model("hits with the stuck flag", env.flag_hits[2], 2 * RESET_ROUNDS);
    env.expect_model("hits with the overrange flag", env.flag_hits[1], RESET_ROUNDS);
  endtask

  // Random settings and Poisson pulses on one seed

  task automatic case_random(int seed);
    string options[$];
    lane_settings settings;
    lane_settings change;
    int gain_high;
    void'($urandom(seed));
    options.push_back("rate=0");
    options.push_back($sformatf("rate.0=%0d", $urandom_range(100_000, 3_000_000)));
    options.push_back($sformatf("skew.0=%0d", $urandom_range(0, 3)));
    if (SAMPLE_WIDTH < 14) options.push_back("amplitude=uniform:0.2:0.95");
    if ($urandom_range(0, 7) == 0) options.push_back("overrange=0.05:1.5");
    env.begin_case($sformatf("random_%0d", seed), seed, "poisson_8m", options);

    gain_high = ($urandom_range(0, 5) == 0) ? 65535 : 24000;
    settings = random_settings(gain_high);
    change = random_settings(gain_high);
    env.load_walk(1'b1);
    if ($urandom_range(0, 2) == 0) env.load_time((longint'(1) << SAMPLE_COUNT_W) - WRAP_MARGIN);
    env.enable(settings);
    env.set_origin();
    if ($urandom_range(0, 2) == 0) begin
      env.tag_fault($urandom_range(100, RANDOM_INSTANTS / 2), $urandom_range(0, 3), 1'($urandom),
                    LOCK_GAP_CYCLES);
    end
    if ($urandom_range(0, 1) == 0) begin
      env.run_instants($urandom_range(1000, RANDOM_INSTANTS / 2));
      env.commit(change);
    end
    env.run_until(int'(env.origin) + RANDOM_INSTANTS);
    env.finish_case();
  endtask

  function automatic lane_settings random_settings(int gain_high);
    lane_settings settings = env.base_settings();
    bit double_mwd = 1'($urandom);
    int gap = ($urandom_range(0, 9) < 7) ? $urandom_range(0, 8) : $urandom_range(0, 63);
    int holdoff;
    case ($urandom_range(
        0, 9
    ))
      0, 1: holdoff = $urandom_range(24, 80);
      2: holdoff = $urandom_range(150, 255);
      default: holdoff = 0;
    endcase
    settings.control(1'b1, double_mwd, 1'($urandom), 1'($urandom_range(0, 2) == 0));
    settings.windows($urandom_range(2, 32), $urandom_range(2, 32), $urandom_range(2, 32), gap);
    settings.cft($urandom_range(1, 8), $urandom_range(80, 140), SAMPLE_WIDTH - 2 + $urandom_range(
                 0, 4));
    settings.holdoff(holdoff);
    settings.baseline($urandom_range(0, 4));
    settings.arrival($urandom_range(120, 300));
    settings.stuck_limit(($urandom_range(0, 4) == 0) ? $urandom_range(6, 40) : 0);
    for (int c = 0; c < CHANNELS; c++) begin
      settings.channel(c, env.pedestal[c], $urandom_range(12000, gain_high),
                       INV_TAU_MATCHED + $urandom_range(0, 3000) - 1500,
                       double_mwd ? $urandom_range(0, 3000) : 0, $urandom_range(30, 120));
    end
    return settings;
  endfunction

  // States that the block decides one instant ahead, with a tag error in each
  // slot of that instant, at lane skews 0 to 3. The error abandons the instant,
  // so BLK_STATUS must never show its state: the busy state of a hit opened at
  // a (full-scale codes at a, the error in a + 1), the idle state after a hit
  // (the error in a + Heff), the drain after a hit that took a commit, and the
  // idle state after the first baseline update of a settle. The state trace
  // checks every display cycle.

  task automatic case_abandoned_display(int skew);
    string options[$] = '{"rate=0", "sigma=0", $sformatf("skew.0=%0d", skew)};
    lane_settings settings;
    int heff;
    int arrival;
    int first;
    int drain_losses;
    int errors;
    int rounds = 0;
    env.begin_case($sformatf("abandoned_display_%0d", skew), SEED_FAULTS, "iso_sweep", options);
    env.lock_gap = 1'b0;
    settings = env.base_settings();
    heff = settings.heff();
    env.start(settings);
    drain_losses = env.model_count(COUNT_DRAIN_LOSS);
    errors = env.model_count(COUNT_TAG_ERRORS);
    for (int slot = 0; slot < CHANNELS; slot++) begin
      for (int gap = 0; gap < 2; gap++) begin
        rounds++;

        // busy from a + 1, then the end of the settle after the relock
        arrival = abandoned_arrival();
        abandoned_fault(arrival + INSTANT_CYCLES + slot, gap);
        env.run_until(int'(env.origin) + 2 + LOCK_GAP_INSTANTS);
        env.wait_instant_state(BLOCK_IDLE, first);
        abandoned_fault(first + INSTANT_CYCLES + slot, gap);
        env.wait_idle();

        // idle from a + Heff
        arrival = abandoned_arrival();
        abandoned_fault(arrival + heff * INSTANT_CYCLES + slot, gap);
        env.run_until(int'(env.origin) + heff + LOCK_GAP_INSTANTS);
        env.wait_idle();

        // drain from a + Heff, with a commit taken while busy
        arrival = abandoned_arrival();
        abandoned_fault(arrival + heff * INSTANT_CYCLES + slot, gap);
        env.run_until(int'(env.origin) + LOSS_INSTANTS);
        env.commit(settings);
        env.wait_idle();
      end
    end
    env.finish_case();
    env.expect_model("hits", env.model_hits_total, 0);
    env.expect_model("drain losses", env.model_count(COUNT_DRAIN_LOSS) - drain_losses, 3 * rounds);
    env.expect_model("tag errors", env.model_count(COUNT_TAG_ERRORS) - errors, 4 * rounds);
  endtask

  // Full-scale codes on channels 0 to 2 of the origin instant, which give an
  // arrival there. Returns the cycle of its channel 0.
  function automatic int abandoned_arrival();
    int arrival;
    env.set_origin();
    arrival = int'(env.origin) * INSTANT_CYCLES + env.skew;
    for (int c = 0; c < CHANNELS - 1; c++) env.forced_code[arrival+c] = env.code_max;
    return arrival;
  endfunction

  // A wrong tag, or valid low, then valid low for a while
  function automatic void abandoned_fault(int at, int gap);
    env.tag_faults.push_back('{cycle: at, wrong_tag: 1'(gap == 0), quiet_cycles: LOCK_GAP_CYCLES});
  endfunction

  // The stuck channels of BLK_STATUS after an apply that sends the lane no
  // instant: one that disables the block, and one that finds the lane
  // unlocked, at lane skews 0 to 3. All four channels are stuck before it.

  task automatic case_clear_stuck(int skew);
    string options[$] = '{"rate=0", "sigma=0", $sformatf("skew.0=%0d", skew)};
    lane_settings settings;
    lane_settings off;
    int fault;
    int applies;
    env.begin_case($sformatf("clear_stuck_%0d", skew), SEED_FAULTS, "iso_sweep", options);
    env.lock_gap = 1'b0;
    settings = env.base_settings();
    settings.stuck_limit(STUCK_LIMIT);
    off = settings.copy();
    off.control(1'b0, 1'b0, 1'b0, 1'b0);
    env.start(settings);

    // disabled by the apply
    env.run_instants(2 * STUCK_LIMIT);
    check_stuck("stuck before the disabling apply", 'hF);
    env.commit(off);
    env.wait_state(BLOCK_DISABLED);
    env.run_instants(RUN_EDGE_INSTANTS);
    check_stuck("stuck after the disabling apply", 0);

    // unlocked at the apply of a drain by the time base
    env.commit(settings);
    env.wait_idle();
    env.run_instants(2 * STUCK_LIMIT);
    check_stuck("stuck before the apply to an unlocked lane", 'hF);
    fault = env.stimulus_cycle + 1;
    env.tag_faults.push_back('{cycle: fault, wrong_tag: 1'b0, quiet_cycles: CLEAR_QUIET_CYCLES});
    env.run_cycles(INSTANT_CYCLES);
    applies = env.model_applies.size();
    env.commit(settings);
    while (env.model_applies.size() == applies || env.cycle < env.model_applies[$] + CLEAR_SHOW_CYCLES) begin
      env.step();
    end
    if (env.stimulus_cycle > fault + CLEAR_QUIET_CYCLES) env.error("the samples came back before the check");
    check_stuck("stuck after the apply to an unlocked lane", 0);
    env.wait_idle();
    env.finish_case();
  endtask

  // BLK_STATUS stuck channels of the lane and the model against the expected mask
  function automatic void check_stuck(string label, int expected);
    int status;
    void'(kgl_dpi_apb_read(env.model, BLOCK_BASE + BLK_STATUS, status));
    env.expect_model({"model ", label}, (status >> 4) & 'hF, expected);
    if (int'(env.bus.lane_ctrl_stuck) != ((status >> 4) & 'hF)) begin
      env.error($sformatf("%s: lane %b, model %b", label, env.bus.lane_ctrl_stuck, 4'(status >> 4)));
    end
  endfunction

  // A tag error (a wrong tag, or valid low) in each slot of three instants
  // after a relock, at lane skews 0 to 3. Every channel holds its code, so
  // all four reach STUCK_LIMIT in instant 12 after the relock:
  // - instant 12, which must count no entry and show no channel stuck
  // - instant 13, after the entry of every channel in 12
  // - instant 0, the relock itself, after a round that left all four stuck
  typedef enum int {
    STUCK_AT_LIMIT,
    STUCK_AFTER_ENTRY,
    STUCK_AT_RELOCK
  } stuck_round_e;

  task automatic case_stuck_abandoned(int skew);
    string options[$] = '{"rate=0", "sigma=0", $sformatf("skew.0=%0d", skew)};
    lane_settings settings;
    stuck_round_e round_kind;
    string label;
    int first;
    int fault;
    int errors;
    int rounds = 0;
    env.begin_case($sformatf("stuck_abandoned_%0d", skew), SEED_FAULTS, "iso_sweep", options);
    env.lock_gap = 1'b0;
    settings = env.base_settings();
    settings.stuck_limit(STUCK_LIMIT);
    env.start(settings);
    errors = env.model_count(COUNT_TAG_ERRORS);

    // one loss of lock first, so that every round starts at a relock
    abandoned_fault(env.stimulus_cycle + 1, 1);
    for (int slot = 0; slot < CHANNELS; slot++) begin
      for (int gap = 0; gap < 2; gap++) begin
        for (int kind = 0; kind < 3; kind++) begin
          round_kind = stuck_round_e'(kind);
          if (round_kind == STUCK_AT_RELOCK && slot == 0) continue;
          rounds++;
          wait_relock(first);
          case (round_kind)
            STUCK_AT_LIMIT: fault = first + STUCK_LIMIT;
            STUCK_AFTER_ENTRY: fault = first + STUCK_LIMIT + 1;
            default: fault = first;
          endcase
          fault = fault * INSTANT_CYCLES + env.skew + slot;
          if (fault < env.stimulus_cycle) env.error("the relock was seen after its fault cycle");
          label = $sformatf("%s, %s in slot %0d", round_kind.name(),
                            (gap == 0) ? "wrong tag" : "valid low", slot);
          stuck_round(label, fault, gap, (round_kind == STUCK_AFTER_ENTRY) ? CHANNELS : 0,
                      (round_kind == STUCK_AFTER_ENTRY) ? 'hF : 0);
        end
      end
    end
    wait_relock(first);
    env.wait_idle();
    env.finish_case();
    env.expect_model("tag errors", env.model_count(COUNT_TAG_ERRORS) - errors, rounds + 1);
  endtask

  // Steps until the model locks again and returns the instant of that lock
  task automatic wait_relock(output int first);
    int previous = env.clear_instant;
    for (int waited = 0; waited < RELOCK_LIMIT_CYCLES; waited++) begin
      if (env.clear_instant != previous) break;
      env.step();
    end
    if (env.clear_instant == previous) env.error("no relock after the tag error");
    first = env.clear_instant;
  endtask

  // The tag error, then STUCK_EVENTS and the stuck channels inside the gap
  task automatic stuck_round(string label, int fault, int gap, int entries, int stuck_mask);
    int model_before = env.model_count(COUNT_STUCK_EVENTS);
    int lane_before = env.lane_count[COUNT_STUCK_EVENTS];
    int model_delta;
    int lane_delta;
    abandoned_fault(fault, gap);
    while (env.stimulus_cycle < fault + STUCK_SHOW_CYCLES) env.step();
    model_delta = env.model_count(COUNT_STUCK_EVENTS) - model_before;
    lane_delta  = env.lane_count[COUNT_STUCK_EVENTS] - lane_before;
    env.expect_model({"stuck events of ", label}, model_delta, entries);
    if (lane_delta != model_delta) begin
      env.error($sformatf("%s: stuck events %0d on the lane, %0d in the model", label, lane_delta,
                          model_delta));
    end
    check_stuck(label, stuck_mask);
  endtask

  task automatic run_directed();
    case_iso_sweep(1, "");
    case_windows("single_mwd_shortest", 1'b0, 2, 2, 2, 0, 1);
    case_windows("single_mwd_longest", 1'b0, 32, 2, 32, 63, 8);
    case_windows("double_mwd_shortest", 1'b1, 2, 2, 2, 0, 1);
    case_windows("double_mwd_longest", 1'b1, 32, 32, 32, 63, 8);
    case_drift();
    case_pileup_pairs();
    case_pileup_poisson();
    case_straddle(1'b0);
    case_straddle(1'b1);
    case_holdoff("holdoff_h_single", 1'b0, 16, 8, 16, 4, 2, 50);
    case_holdoff("holdoff_gap_single", 1'b0, 16, 8, 32, 30, 2, 0);
    case_holdoff("holdoff_mwd_single", 1'b0, 32, 8, 8, 2, 8, 0);
    case_holdoff("holdoff_h_double", 1'b1, 16, 16, 16, 4, 4, 80);
    case_holdoff("holdoff_gap_double", 1'b1, 8, 8, 16, 20, 2, 0);
    case_protection(1'b0);
    case_protection(1'b1);
    case_reject_at_end();
    case_no_time();
    case_tag_errors();
    case_window_change();
    case_overrange();
    case_stuck();
    case_reset();
    case_time_wrap();
    case_run_toggle();
    case_lock_immediate();
    case_commit_idle();
    for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_commit_skew(skew);
    case_pairs_m(1'b0);
    case_pairs_m(1'b1);
    case_pair_spacing();
    case_double_lobe(16, 16);
    case_double_lobe(8, 24);
    case_pileup_delay(4);
    case_pileup_delay(8);
    case_flags_stuck();
    case_flags_overrange();
    case_flags_after_reset();
  endtask

  initial begin
    string suite;
    string record_prefix;
    string verdict;
    int seed;
    int rounds;
    if (!$value$plusargs("suite=%s", suite)) suite = SUITE;
    if (!$value$plusargs("name=%s", top_name)) top_name = TOP_NAME;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("record=%s", record_prefix)) record_prefix = "";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    env = new(bus, SAMPLE_WIDTH, top_name);
    env.verbose = $test$plusargs("verbose");

    // A falling edge before the first clock edge, because the random initial
    // value of rst_n may already be low and then nothing would reset
    bus.rst_n = 1'b1;
    #(RESET_EDGE_NS);
    bus.rst_n = 1'b0;

    case (suite)
      "directed": run_directed();
      "random": case_random(seed);
      "sweep": case_iso_sweep(rounds, record_prefix);
      "commit_error": case_commit_tag_error();
      "drain_lock_loss": begin
        for (int skew = 0; skew < INSTANT_CYCLES; skew++) begin
          case_drain_lock_loss(skew, 1'b0);
          case_drain_lock_loss(skew, 1'b1);
        end
      end
      "early_relock": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_early_relock(skew);
      "sync_commit": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_sync_commit(skew);
      "relock_at_start": begin
        for (int skew = 0; skew < INSTANT_CYCLES; skew++) begin
          case_relock_at_start(skew);
          case_relock_edges(skew);
          case_relock_lost_in_drain(skew);
          case_start_lock_loss(skew);
        end
      end
      "relock_run": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_relock_run(skew);
      "relock_apply": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_relock_apply(skew);
      "relock_clear": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_relock_clear(skew);
      "second_commit": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_second_commit(skew);
      "sync_drain": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_sync_drain(skew);
      "clear_tag_error": begin
        for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_clear_tag_error(skew);
      end
      "relock_lost": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_relock_lost(skew);
      "clear_sample": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_clear_sample(skew);
      "overrange": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_overrange_codes(skew);
      "clear_stuck": for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_clear_stuck(skew);
      "stuck_abandoned": begin
        for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_stuck_abandoned(skew);
      end
      "abandoned_display": begin
        for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_abandoned_display(skew);
      end
      "edges": begin
        for (int skew = 0; skew < INSTANT_CYCLES; skew++) case_relock_timed_drain(skew);
        case_abandon_leaving();
        case_stuck_saturation();
        case_snapshot_window(4, 12);
        case_snapshot_window(0, 0);
        case_arrival_at_apply();
      end
      default: begin
        $display("FAIL %s: unknown suite %s", top_name, suite);
        $fatal(1);
      end
    endcase

    $display("%s: %0d hits checked, lane latency %0d to %0d cycles after the model", top_name,
             env.total_hits, env.latency_low, env.latency_high);
    if (env.total_hits == 0) verdict = "none compared";
    else verdict = (env.hit_errors == 0) ? "pass" : "FAIL";
    $display("%-36s %14d %14s  %s", "hits not bit-exact to the C model", env.hit_errors, "0",
             verdict);
    if (env.passed()) begin
      $display("PASS %s", top_name);
    end else begin
      $display("FAIL %s: %0d mismatches in %0d of %0d cases", top_name, env.total_errors,
               env.cases_failed, env.cases_run);
    end
    $finish;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      $display("FAIL %s: watchdog after %0d cycles", top_name, cycles);
      $fatal(1);
    end
  end

endmodule
