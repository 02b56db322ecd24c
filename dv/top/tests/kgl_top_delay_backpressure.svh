// Delay line filled to overflow under a link stall that holds the merge for longer than the delay
task automatic kgl_top_delay_backpressure_body();
  localparam int BLOCKS = 16;
  localparam int PAIR_MASK = 'hFF;
  localparam int FLOOD_FIRST = 8;
  localparam int CAP_SHIFT = 16;
  localparam int FLOOD_RESERVED = 11;
  localparam int WINDOW = 255;
  localparam int DELAY = 1024;
  localparam int SETTLE_CYCLES = 4000;
  localparam longint INSTANT = 4;
  localparam longint unsigned NEVER = 64'h4000_0000_0000_0000;
  localparam longint unsigned CYCLE_LIMIT = 1_000_000;
  localparam int PROMPTS_ADDRESS = 'h100;
  localparam int DELAY_LINE_DROPS_ADDRESS = 'h110;

  // Traffic instants. Blocks 8 to 15 fire together every 26 instants, which
  // overflows the delay line long before the stall, and pair with no block.
  // Four bursts of four pairs on blocks 0 to 7 give 112 prompt records, and
  // the prompt queue fills while the third is decided. The probe burst of
  // three pairs comes next, before the first copy is due, so its singles wait
  // in the stalled merge and find a full line when it resumes. Its echo one
  // delay later would pair with their copies. The control burst of two pairs
  // comes once enough copies are due to leave room, and its echo meets its
  // copies.
  localparam int FLOOD_SPACING = 26;
  localparam int FLOOD_UNTIL = 1150;
  localparam int BURSTS = 4;
  localparam int FIRST_BURST = 860;
  localparam int BURST_SPACING = 40;
  localparam int BURST_PAIRS = 4;
  localparam int PROBE = 1010;
  localparam int PROBE_PAIRS = 3;
  localparam int CONTROL = 1300;
  localparam int CONTROL_PAIRS = 2;
  localparam int RELEASE = 2500;
  localparam int MERGE_BOUND = 256;

  // The merge stalls once the prompt queue is full, so the model's merge is
  // held from its 64th record
  localparam int QUEUE_RECORDS = 64;
  localparam int MIN_RECORDS = 100;

  string traffic;
  int seed;
  int drops_at_hold;
  int drops;
  int prompts;
  longint hold_instant;

  if (NUM_BLOCKS != BLOCKS || MERGE_DEPTH != 128) begin
    $display("FAIL tb_kgl_top_delay_backpressure needs 16 blocks and merge depth 128");
    $fatal(1);
  end
  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();

  // Reservations cover every single a block can hold through the stall, so
  // no single is refused for space wherever the chip's merge stops. The pair
  // blocks share the pool of 40 entries, which holds all their bursts.
  void'(kgl_seq_set("window", WINDOW));
  void'(kgl_seq_set("delay", DELAY));
  void'(kgl_seq_set("run_singles", 0));
  for (int b = 0; b < BLOCKS; b++) begin
    void'(kgl_seq_set_block(b, "pair_map", b < FLOOD_FIRST ? PAIR_MASK : 0));
    void'(kgl_seq_set_block(
        b, "buffer", (MERGE_DEPTH << CAP_SHIFT) | (b < FLOOD_FIRST ? 0 : FLOOD_RESERVED)
    ));
  end
  u_bench.run_sequence("coinc");
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);
  u_bench.run_sequence("sync_value");
  u_bench.pulse_sync();

  u_bench.link.stall_period = NEVER;
  u_bench.link.stall_length = NEVER;
  u_bench.link.set_profile(LINK_STALL);
  u_bench.run_sequence("run");

  traffic = $sformatf("rate=0;spacing=%0d", FLOOD_SPACING);
  for (int b = FLOOD_FIRST; b < BLOCKS; b++) begin
    traffic = {traffic, $sformatf(";rate.%0d=1;until.%0d=%0d", b, b, FLOOD_UNTIL)};
  end
  for (int burst = 0; burst < BURSTS; burst++) begin
    traffic = {
      traffic,
      $sformatf(";pair_burst=%0d:%0d:0:0", FIRST_BURST + burst * BURST_SPACING, BURST_PAIRS)
    };
  end
  traffic = {
    traffic,
    $sformatf(
        ";pair_burst=%0d:%0d:0:0;pair_burst=%0d:%0d:0:0",
        PROBE,
        PROBE_PAIRS,
        PROBE + DELAY,
        PROBE_PAIRS
    ),
    $sformatf(
        ";pair_burst=%0d:%0d:0:0;pair_burst=%0d:%0d:0:0",
        CONTROL,
        CONTROL_PAIRS,
        CONTROL + DELAY,
        CONTROL_PAIRS
    )
  };
  u_bench.start_traffic("poisson_8m", traffic, seed);

  while (kgl_dpi_global_counter(
      u_bench.model, PROMPTS_ADDRESS
  ) < QUEUE_RECORDS) begin
    @(negedge u_bench.clk);
  end
  kgl_dpi_hold_merge(u_bench.model, 1);
  hold_instant  = longint'(u_bench.traffic_cycles) / INSTANT;
  drops_at_hold = kgl_dpi_global_counter(u_bench.model, DELAY_LINE_DROPS_ADDRESS);
  $display("merge held in the model from traffic instant %0d, %0d delay line drops so far",
           hold_instant, drops_at_hold);
  if (hold_instant >= longint'(PROBE) + longint'(MERGE_BOUND)) begin
    u_bench.error("the model's merge released the probe burst before its hold");
  end

  while (u_bench.traffic_cycles < INSTANT * longint'(RELEASE)) @(negedge u_bench.clk);
  if (u_bench.beats_seen != 0) begin
    u_bench.error($sformatf("%0d beats taken while the link was stalled", u_bench.beats_seen));
  end
  kgl_dpi_hold_merge(u_bench.model, 0);
  u_bench.link.set_profile(LINK_FULL);
  u_bench.idle_stream_cycles = 0;
  u_bench.stop_traffic();
  u_bench.drain_and_check();
  u_bench.check_identity(1'b1);

  // The probe's singles and the flood singles held with them must be dropped
  // in the model, and no block may lose a single to buffer space
  drops   = u_bench.register_value[DELAY_LINE_DROPS_ADDRESS];
  prompts = u_bench.register_value[PROMPTS_ADDRESS];
  $display(
      "delay line drops: %0d before the hold and %0d in all (model %0d), %0d prompt and %0d delayed records",
      drops_at_hold, drops, u_bench.model_value[DELAY_LINE_DROPS_ADDRESS], prompts,
      u_bench.packets[PACKET_DELAYED]);
  if (u_bench.model_value[DELAY_LINE_DROPS_ADDRESS] <= drops_at_hold) begin
    u_bench.error("the model drops no single that waited in the held merge");
  end
  if (u_bench.packets[PACKET_DELAYED] == 0) begin
    u_bench.error("no delayed record, so the control burst found no room in the line");
  end
  if (u_bench.model_value[PROMPTS_ADDRESS] < MIN_RECORDS) begin
    u_bench.error($sformatf(
                  "the model has only %0d prompt records, too few to fill the queue",
                  u_bench.model_value[PROMPTS_ADDRESS]
                  ));
  end
  for (int b = 0; b < BLOCKS; b++) begin
    if (u_bench.counter_of(b, "buffer_full_drop") != 0) begin
      u_bench.error(
          $sformatf(
          "block %0d: %0d singles refused for space", b, u_bench.counter_of(b, "buffer_full_drop")
          ));
    end
  end
  u_bench.finish("tb_kgl_top_delay_backpressure");
endtask
