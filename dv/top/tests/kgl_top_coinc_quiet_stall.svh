// Prompt records held behind a stopped link while lone singles of one block keep passing
task automatic kgl_top_coinc_quiet_stall_body();
  localparam int SETTLE_CYCLES = 4000;
  localparam int PAIR_BLOCK_A = 0;
  localparam int PAIR_BLOCK_B = 1;
  localparam int LONE_BLOCK = 2;
  localparam int PAIR_SPACING = 40;
  localparam int LONE_SPACING = 60;
  localparam int LONE_SINGLES = 20 * NUM_BLOCKS;
  localparam int MERGE_CYCLES = 4000;
  localparam longint unsigned STALL_FOREVER = 64'd1 << 40;
  localparam longint unsigned CYCLE_LIMIT = 1_000_000;

  // The egress takes 67 records before it stops, two more fill the prompt
  // window's output skid, and the last one waits in the window's report
  // stage, where it holds back the window's decided progress while the
  // array keeps taking singles.
  localparam int PAIRS = 70;
  localparam int HELD_MIN = 3;

  int seed;
  int prompts_address;
  int queued;
  int model_queued;
  int rtl_error;
  int model_error;
  int refused;
  string name;

  name = NUM_BLOCKS == 16 ? "tb_kgl_top_coinc_quiet_stall" :
      $sformatf("tb_kgl_top_coinc_quiet_stall%0d", NUM_BLOCKS);
  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();

  // Prompt window alone under all pairs, and no singles list
  void'(kgl_seq_set("delayed", 0));
  void'(kgl_seq_set("run_singles", 0));
  u_bench.run_sequence("coinc");
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);
  prompts_address = kgl_seq_global_address("prompts");

  u_bench.link.stall_period = STALL_FOREVER;
  u_bench.link.stall_length = STALL_FOREVER - 1;
  u_bench.link.set_profile(LINK_STALL);
  u_bench.run_sequence("run");

  // Blocks 0 and 1 fire within one sample of each other, well inside the
  // window of 2 samples, so every pulse of the train gives one record
  u_bench.start_traffic("poisson_8m", $sformatf(
                        "rate=0;rate.%0d=1e6;rate.%0d=1e6;spacing=%0d;until=%0d;amplitude=fixed:0.5",
                        PAIR_BLOCK_A,
                        PAIR_BLOCK_B,
                        PAIR_SPACING,
                        PAIRS * PAIR_SPACING
                        ), seed);
  u_bench.run_instants(PAIRS * PAIR_SPACING);
  u_bench.stop_traffic();

  // Then block 2 alone, far from every other single
  u_bench.start_traffic("poisson_8m", $sformatf(
                        "rate=0;rate.%0d=1e6;spacing=%0d;until=%0d;amplitude=fixed:0.5",
                        LONE_BLOCK,
                        LONE_SPACING,
                        LONE_SINGLES * LONE_SPACING
                        ), seed + 1);
  u_bench.run_instants(LONE_SINGLES * LONE_SPACING);
  u_bench.stop_traffic();
  u_bench.wait_cycles(MERGE_CYCLES);

  // PROMPTS counts the records queued, while the model has decided them all
  u_bench.apb_access(ACCESS_READ, prompts_address, 0, 0, rtl_error, queued, model_error,
                     model_queued);
  $display("stall: %0d of %0d prompt records queued, %0d lone pulses on block %0d",
           queued, model_queued, u_bench.injected[LONE_BLOCK], LONE_BLOCK);
  if (model_queued != PAIRS) begin
    u_bench.error($sformatf("the model decided %0d prompt records, expected %0d", model_queued,
                            PAIRS));
  end
  if (model_queued - queued < HELD_MIN) begin
    u_bench.error($sformatf("%0d prompt records held in the coincidence unit, expected %0d or more",
                            model_queued - queued, HELD_MIN));
  end
  if (u_bench.injected[LONE_BLOCK] != longint'(LONE_SINGLES)) begin
    u_bench.error($sformatf("%0d lone pulses injected, expected %0d", u_bench.injected[LONE_BLOCK],
                            LONE_SINGLES));
  end

  u_bench.link.set_profile(LINK_FULL);
  u_bench.drain_and_check();
  u_bench.check_identity(1'b0);
  refused = 0;
  for (int b = 0; b < NUM_BLOCKS; b++) begin
    refused += u_bench.counter_of(b, "buffer_full_drop");
  end
  if (refused != 0) begin
    u_bench.error(
        $sformatf(
        "%0d singles refused for buffer space, so the model cannot follow the run", refused));
  end
  $display("%0d pulses gave %0d prompt records", u_bench.total_injected(),
           u_bench.packets[PACKET_PROMPT]);
  u_bench.finish(name);
endtask
