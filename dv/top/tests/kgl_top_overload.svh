// Shared singles buffer under overload, token bucket, and a reservation change with singles held

// Blocks 0 to 7 pair among themselves. The others never pair, so their buffer
// losses leave the coincidence stream as the model has it.
localparam int OVERLOAD_CHANGED = 8;
localparam int OVERLOAD_TAKER = 9;
localparam int OVERLOAD_CAPPED = 10;
localparam int OVERLOAD_TOKEN = 11;
localparam int OVERLOAD_PROTECTED = 12;
localparam int OVERLOAD_FIRST_OVERFLOW = 13;

function automatic int kgl_top_overload_reserved(input int block);
  case (block)
    8: return 16;
    9: return 0;
    10: return 1;
    11: return 2;
    12: return 24;
    13: return 0;
    14: return 3;
    15: return 4;
    default: return 8;
  endcase
endfunction

function automatic int kgl_top_overload_cap(input int block);
  case (block)
    8, 9, 13: return 128;
    10: return 5;
    11: return 16;
    12: return 24;
    14: return 6;
    15: return 32;
    default: return 10;
  endcase
endfunction

// One traffic phase, then quiet until its last single has passed admission
task automatic kgl_top_overload_phase(input string options, input int instants,
                                      input int traffic_seed);
  localparam int QUIET_INSTANTS = 100;
  u_bench.start_traffic("poisson_8m", {"rate=0;", options}, traffic_seed);
  u_bench.run_instants(instants);
  u_bench.stop_traffic();
  u_bench.run_instants(QUIET_INSTANTS);
endtask

// Periodic pulses on the given blocks, count of them each
function automatic string kgl_top_overload_periodic(input int mask, input int spacing,
                                                    input int count);
  string options;
  options = $sformatf("spacing=%0d;until=%0d", spacing, spacing * (count + 1));
  for (int b = 0; b < 32; b++) begin
    if (((mask >> b) & 1) != 0) begin
      options = {options, $sformatf(";rate.%0d=1", b)};
    end
  end
  return options;
endfunction

// Both buffer outcomes of a block, compared with the model while the merge is held
task automatic kgl_top_overload_exact(input int block, output int accepted, output int refused);
  int accepted_address;
  int refused_address;
  int model_accepted;
  int model_refused;
  accepted_address = kgl_seq_counter_address(block, "accepted");
  refused_address = kgl_seq_counter_address(block, "buffer_full_drop");
  u_bench.read_register(accepted_address, accepted);
  u_bench.read_register(refused_address, refused);
  model_accepted = kgl_dpi_counter(u_bench.model, block, 'h80);
  model_refused = kgl_dpi_counter(u_bench.model, block, 'h90);
  if (accepted != model_accepted || refused != model_refused) begin
    u_bench.error($sformatf(
                  "block %0d with the merge stalled: accepted %0d and buffer-full %0d, the model has %0d and %0d",
                  block,
                  accepted,
                  refused,
                  model_accepted,
                  model_refused
                  ));
  end
endtask

// Counts of the given blocks before a phase, and their changes after it
task automatic kgl_top_overload_snap(input int mask, ref int accepted[32], ref int refused[32]);
  for (int b = 0; b < 32; b++) begin
    if (((mask >> b) & 1) != 0) begin
      kgl_top_overload_exact(b, accepted[b], refused[b]);
    end
  end
endtask

// Stalls the link, fills both coincidence queues from four bursts on blocks 0
// to 7 a delay apart (112 prompt and 84 delayed records), then holds the
// model's merge. The protected block's first singles go into the slack that
// the coincidence unit has behind a full queue, so the merge is stalled for
// good before any block under test sends.
task automatic kgl_top_overload_stall(input int traffic_seed);
  localparam int DELAY = 256;
  localparam int FILL_INSTANTS = 1000;
  localparam int DECIDE_INSTANTS = 1000;
  localparam int FILLER_SINGLES = 8;
  localparam longint unsigned NEVER = 64'h4000_0000_0000_0000;
  string fill;

  u_bench.link.stall_period = NEVER;
  u_bench.link.stall_length = NEVER;
  u_bench.link.set_profile(LINK_STALL);
  fill = "";
  for (int burst = 0; burst < 4; burst++) begin
    fill = {fill, $sformatf("pair_burst=%0d:4:0:0;", 100 + burst * DELAY)};
  end
  kgl_top_overload_phase(fill, FILL_INSTANTS, traffic_seed);
  u_bench.run_instants(DECIDE_INSTANTS);
  kgl_dpi_hold_merge(u_bench.model, 1);
  kgl_top_overload_phase(kgl_top_overload_periodic(1 << OVERLOAD_PROTECTED, 40, FILLER_SINGLES),
                         40 * (FILLER_SINGLES + 2), traffic_seed + 1);
endtask

task automatic kgl_top_overload_release();
  kgl_dpi_hold_merge(u_bench.model, 0);
  u_bench.link.set_profile(LINK_FULL);

  // Stalled cycles count as quiet, so the count restarts with the link
  u_bench.idle_stream_cycles = 0;
  u_bench.wait_stream_quiet();
endtask

task automatic kgl_top_overload_body();
  localparam int BLOCKS = 16;
  localparam int PAIR_MASK = 'hFF;
  localparam int CHANGED_RESERVED = 2;
  localparam int CHANGED_CAP = 2;
  localparam int BUFFER_ADDRESS = 'h1000 + 'h100 * OVERLOAD_CHANGED + 'h20;
  localparam int CAP_SHIFT = 16;
  localparam int WINDOW = 255;
  localparam int SETTLE_CYCLES = 4000;
  localparam longint unsigned CYCLE_LIMIT = 3_000_000;
  localparam int OVERFLOW_MASK = 'hE000;

  // The token block runs at 2 M pulses/s against about 690 k tokens/s
  localparam int TOKEN_RATE = 400;
  localparam int TOKEN_DEPTH = 4;
  localparam int TOKEN_INSTANTS = 4000;

  // Singles per block and phase, from periodic pulses 40 or 30 instants apart
  localparam int CAPPED_SINGLES = 11;
  localparam int CHANGED_SINGLES = 10;
  localparam int TAKER_SINGLES = 40;
  localparam int OVERFLOW_SINGLES = 10;
  localparam int FLOOD_SINGLES = 40;
  localparam int APPLY_INSTANTS = 400;

  bit unsynced;
  string name;
  int seed;
  int value;
  int model_value;
  int accepted[32];
  int refused[32];
  int before_accepted[32];
  int before_refused[32];
  int held;
  int protected_before;
  int pool_after;
  int expected;
  int reserved_sum;
  string loss_names[7] = '{
      "drain_loss",
      "admission_drop",
      "buffer_full_drop",
      "late_drop",
      "invalid_energy",
      "disabled_crystal",
      "no_time"
  };

  // Without the sync, the time base phase against the tags is the one reset left
  unsynced = $test$plusargs("unsynced");
  name = unsynced ? "tb_kgl_top_overload_unsynced" : "tb_kgl_top_overload";
  if (NUM_BLOCKS != BLOCKS || MERGE_DEPTH != 128) begin
    $display("FAIL %s needs 16 blocks and merge depth 128", name);
    $fatal(1);
  end
  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();

  reserved_sum = 0;
  for (int b = 0; b < BLOCKS; b++) begin
    void'(kgl_seq_set_block(b, "buffer", (kgl_top_overload_cap(b) << CAP_SHIFT) |
                                         kgl_top_overload_reserved(b)));
    void'(kgl_seq_set_block(b, "pair_map", b < 8 ? PAIR_MASK : 0));
    reserved_sum += kgl_top_overload_reserved(b);
  end
  void'(kgl_seq_set_block(OVERLOAD_TOKEN, "token", (TOKEN_DEPTH << 16) | TOKEN_RATE));
  void'(kgl_seq_set("window", WINDOW));
  u_bench.run_sequence("coinc");
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);
  u_bench.run_sequence("sync_value");
  if (!unsynced) begin
    u_bench.pulse_sync();
  end
  u_bench.link.set_profile(LINK_FULL);
  u_bench.run_sequence("run");

  // Token bucket with the link open and every block busy
  kgl_top_overload_phase($sformatf("rate=200e3;rate.%0d=2e6;pair=random;pair_blocks=%0d;pair_rate=500e3",
                                   OVERLOAD_TOKEN, PAIR_MASK), TOKEN_INSTANTS, seed);
  u_bench.run_instants(TOKEN_INSTANTS / 4);
  u_bench.read_register(kgl_seq_counter_address(OVERLOAD_TOKEN, "admission_drop"), value);
  u_bench.read_register(kgl_seq_counter_address(OVERLOAD_TOKEN, "accepted"), model_value);
  $display("token block %0d: %0d singles admitted, %0d without a token (depth %0d)",
           OVERLOAD_TOKEN, model_value, value, TOKEN_DEPTH);
  if (value == 0 || model_value <= TOKEN_DEPTH) begin
    u_bench.error("the token block was never refused, or its bucket never refilled");
  end

  // The capped block takes its reservation and then pool entries up to its cap
  kgl_top_overload_snap(1 << OVERLOAD_PROTECTED, before_accepted, before_refused);
  protected_before = before_accepted[OVERLOAD_PROTECTED] + before_refused[OVERLOAD_PROTECTED];
  kgl_top_overload_stall(seed + 10);
  kgl_top_overload_snap(1 << OVERLOAD_CAPPED, before_accepted, before_refused);
  kgl_top_overload_phase(kgl_top_overload_periodic(1 << OVERLOAD_CAPPED, 40, CAPPED_SINGLES),
                         40 * (CAPPED_SINGLES + 2), seed + 20);
  kgl_top_overload_snap(1 << OVERLOAD_CAPPED, accepted, refused);
  if (accepted[OVERLOAD_CAPPED] - before_accepted[OVERLOAD_CAPPED] !=
      kgl_top_overload_cap(OVERLOAD_CAPPED)) begin
    u_bench.error($sformatf("capped block accepted %0d, its cap is %0d",
                            accepted[OVERLOAD_CAPPED] - before_accepted[OVERLOAD_CAPPED],
                            kgl_top_overload_cap(OVERLOAD_CAPPED)));
  end

  // The changed block holds singles charged to its reservation, then drops
  // the reservation and the cap below what it holds
  kgl_top_overload_snap(1 << OVERLOAD_CHANGED, before_accepted, before_refused);
  kgl_top_overload_phase(kgl_top_overload_periodic(1 << OVERLOAD_CHANGED, 40, CHANGED_SINGLES),
                         40 * (CHANGED_SINGLES + 2), seed + 30);
  kgl_top_overload_snap(1 << OVERLOAD_CHANGED, accepted, refused);
  held = accepted[OVERLOAD_CHANGED] - before_accepted[OVERLOAD_CHANGED];
  if (held <= CHANGED_RESERVED || held >= kgl_top_overload_reserved(OVERLOAD_CHANGED) ||
      refused[OVERLOAD_CHANGED] != before_refused[OVERLOAD_CHANGED]) begin
    u_bench.error($sformatf("changed block holds %0d singles, not between %0d and %0d", held,
                            CHANGED_RESERVED + 1, kgl_top_overload_reserved(OVERLOAD_CHANGED) - 1));
  end
  u_bench.write_register(BUFFER_ADDRESS, (CHANGED_CAP << CAP_SHIFT) | CHANGED_RESERVED, 0);
  u_bench.write_register(kgl_seq_global_address("commit"), 1 << OVERLOAD_CHANGED, 0);
  u_bench.run_instants(APPLY_INSTANTS);
  u_bench.read_register(kgl_seq_global_address("commit"), value);
  if (value != 0) begin
    u_bench.error($sformatf("commit still pending (%08h) after %0d instants", value,
                            APPLY_INSTANTS));
  end

  // Charges are not moved, so the pool grows by the whole change while the
  // changed block keeps its singles, and the taker gets every pool entry the
  // capped block left. The changed block is refused at its new cap.
  reserved_sum += CHANGED_RESERVED - kgl_top_overload_reserved(OVERLOAD_CHANGED);
  pool_after = MERGE_DEPTH - reserved_sum;
  expected = pool_after - (kgl_top_overload_cap(OVERLOAD_CAPPED) -
                           kgl_top_overload_reserved(OVERLOAD_CAPPED));
  kgl_top_overload_snap(1 << OVERLOAD_TAKER, before_accepted, before_refused);
  kgl_top_overload_phase(kgl_top_overload_periodic((1 << OVERLOAD_TAKER) | (1 << OVERLOAD_CHANGED),
                                                   30, TAKER_SINGLES), 30 * (TAKER_SINGLES + 2),
                         seed + 40);
  kgl_top_overload_snap((1 << OVERLOAD_TAKER) | (1 << OVERLOAD_CHANGED), accepted, refused);
  $display("reservation change: %0d singles held, pool %0d after the apply, taker accepted %0d and refused %0d",
           held, pool_after, accepted[OVERLOAD_TAKER] - before_accepted[OVERLOAD_TAKER],
           refused[OVERLOAD_TAKER] - before_refused[OVERLOAD_TAKER]);
  if (accepted[OVERLOAD_TAKER] - before_accepted[OVERLOAD_TAKER] != expected ||
      refused[OVERLOAD_TAKER] == before_refused[OVERLOAD_TAKER]) begin
    u_bench.error($sformatf("pool taker accepted %0d, expected %0d and a full pool after them",
                            accepted[OVERLOAD_TAKER] - before_accepted[OVERLOAD_TAKER], expected));
  end
  if (accepted[OVERLOAD_CHANGED] - before_accepted[OVERLOAD_CHANGED] != held) begin
    u_bench.error($sformatf("changed block accepted %0d singles above its new cap of %0d",
                            accepted[OVERLOAD_CHANGED] - before_accepted[OVERLOAD_CHANGED] - held,
                            CHANGED_CAP));
  end

  // With the pool used up, each overflow block keeps only its reservation and
  // the protected block, inside its own, loses nothing
  kgl_top_overload_snap(OVERFLOW_MASK | (1 << OVERLOAD_PROTECTED), before_accepted,
                        before_refused);
  kgl_top_overload_phase(kgl_top_overload_periodic(OVERFLOW_MASK | (1 << OVERLOAD_PROTECTED), 40,
                                                   OVERFLOW_SINGLES), 40 * (OVERFLOW_SINGLES + 2),
                         seed + 50);
  kgl_top_overload_snap(OVERFLOW_MASK | (1 << OVERLOAD_PROTECTED), accepted, refused);
  for (int b = OVERLOAD_PROTECTED; b < BLOCKS; b++) begin
    int singles;
    int kept;
    singles = accepted[b] + refused[b] - before_accepted[b] - before_refused[b];
    kept = b == OVERLOAD_PROTECTED || singles < kgl_top_overload_reserved(b) ? singles :
        kgl_top_overload_reserved(b);
    $display("block %0d, reservation %0d: %0d singles with the pool used up, %0d refused", b,
             kgl_top_overload_reserved(b), singles, refused[b] - before_refused[b]);
    if (accepted[b] - before_accepted[b] != kept) begin
      u_bench.error($sformatf("block %0d accepted %0d of %0d singles, expected %0d", b,
                              accepted[b] - before_accepted[b], singles, kept));
    end
  end
  if (accepted[OVERLOAD_PROTECTED] + refused[OVERLOAD_PROTECTED] - protected_before >=
      kgl_top_overload_reserved(OVERLOAD_PROTECTED)) begin
    u_bench.error("the protected block reached its reservation, so the run shows nothing for it");
  end
  kgl_top_overload_release();

  // Every entry held at the apply is released, so the new reservation holds
  // again: the changed block's one single is written while block 13 takes
  // the whole pool
  kgl_top_overload_stall(seed + 60);
  kgl_top_overload_snap((1 << OVERLOAD_CHANGED) | (1 << OVERLOAD_FIRST_OVERFLOW), before_accepted,
                        before_refused);
  kgl_top_overload_phase({kgl_top_overload_periodic(1 << OVERLOAD_FIRST_OVERFLOW, 30, FLOOD_SINGLES),
                          $sformatf(";pair_burst=%0d:1:0:%0d", 30 * FLOOD_SINGLES + 45,
                                    OVERLOAD_CHANGED)}, 30 * (FLOOD_SINGLES + 3), seed + 70);
  kgl_top_overload_snap((1 << OVERLOAD_CHANGED) | (1 << OVERLOAD_FIRST_OVERFLOW), accepted,
                        refused);
  if (accepted[OVERLOAD_CHANGED] - before_accepted[OVERLOAD_CHANGED] != 1 ||
      refused[OVERLOAD_CHANGED] != before_refused[OVERLOAD_CHANGED] ||
      refused[OVERLOAD_FIRST_OVERFLOW] == before_refused[OVERLOAD_FIRST_OVERFLOW]) begin
    u_bench.error($sformatf(
                  "after the release the changed block accepted %0d and refused %0d, block 13 refused %0d",
                  accepted[OVERLOAD_CHANGED] - before_accepted[OVERLOAD_CHANGED],
                  refused[OVERLOAD_CHANGED] - before_refused[OVERLOAD_CHANGED],
                  refused[OVERLOAD_FIRST_OVERFLOW] - before_refused[OVERLOAD_FIRST_OVERFLOW]
                  ));
  end
  kgl_top_overload_release();

  u_bench.drain_and_check();
  u_bench.reconcile_singles(u_bench.all_blocks());
  u_bench.check_identity(1'b0);
  for (int b = 0; b < BLOCKS; b++) begin
    int loss;
    loss = 0;
    foreach (loss_names[i]) begin
      loss += u_bench.counter_of(b, loss_names[i]);
    end
    if (u_bench.counter_of(b, "loss") != loss) begin
      u_bench.error($sformatf("block %0d: LOSS %0d, its parts sum to %0d", b,
                              u_bench.counter_of(b, "loss"), loss));
    end
    if (u_bench.counter_of(b, "late_drop") != 0) begin
      u_bench.error($sformatf("block %0d: %0d late singles", b, u_bench.counter_of(b, "late_drop")));
    end
  end
  u_bench.finish(name);
endtask
