// kgl_coinc_window against a reference of its policy, on a stream of a few singles
module kgl_coinc_policy_top
  import kgl_pkg::*;
#(
    parameter int unsigned POLICY     = 1,
    parameter bit          DELAYED    = 1'b0,
    parameter int unsigned NUM_BLOCKS = 4,
    parameter int unsigned SINGLES    = 4
) (
    input logic       clk,
    input logic       single_offer,
    input logic       copy_offer,
    input logic [1:0] single_block,
    input logic [1:0] single_step,
    input logic [1:0] single_energy,
    input logic [1:0] progress_step,
    input logic       out_ready
);

  localparam int unsigned SEQ_W = $clog2(SINGLES + 1);
  localparam int unsigned STEPS_W = $clog2(SINGLES * 4);
  localparam int unsigned PLACE_W = $clog2(2 * SINGLES + 1);

  // The prompt window of half a sample spans two time steps of the stream.
  // The delayed window of a quarter sample spans one, and its delay of one
  // sample spans four.
  localparam int unsigned STEP = 16;
  localparam int unsigned WINDOW = DELAYED ? 16 : 32;
  localparam int unsigned DELAY = DELAYED ? 64 : 0;

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

  // Stream, with the copies merged in for the delayed window
  logic                                        in_valid;
  logic                                        in_ready;
  kgl_single_t                                 stream_single;
  kgl_ring_single_t                            in_single;
  logic                                        in_copy;
  kgl_time_t                                   in_time;
  kgl_time_t                                   progress;
  logic                                        accepted;
  logic             [SINGLES-1:0]              taken;
  logic             [SINGLES-1:0]              copy_taken;
  logic             [SINGLES-1:0][STEPS_W-1:0] steps;
  logic             [SINGLES-1:0][        1:0] blocks;
  logic             [SINGLES-1:0][        1:0] energies;
  logic             [SINGLES-1:0][PLACE_W-1:0] places;
  logic             [SINGLES-1:0][PLACE_W-1:0] copy_places;

  kgl_formal_stream #(
      .SINGLES  (SINGLES),
      .STEP     (STEP),
      .BLOCK_GAP(2 * WINDOW),
      .DELAY    (DELAY)
  ) u_stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .single_offer (single_offer),
      .copy_offer   (copy_offer),
      .single_block (single_block & 2'(NUM_BLOCKS - 1)),
      .single_step  (single_step),
      .single_energy(single_energy),
      .progress_step(progress_step),
      .out_valid    (in_valid),
      .out_ready    (in_ready),
      .out_single   (stream_single),
      .out_copy     (in_copy),
      .out_time     (in_time),
      .progress     (progress),
      .accepted     (accepted),
      .taken        (taken),
      .copy_taken   (copy_taken),
      .steps        (steps),
      .blocks       (blocks),
      .energies     (energies),
      .places       (places),
      .copy_places  (copy_places)
  );

  logic       out_valid;
  kgl_coinc_t record;
  logic       killed;
  logic       overflow;
  logic       idle;

  // Every block is owned and no gap is open
  logic       withheld;
  kgl_time_t  decided_progress;

  kgl_coinc_window #(
      .NUM_BLOCKS  (NUM_BLOCKS),
      .LOCAL_BLOCKS(NUM_BLOCKS),
      .GAP_SPANS   (1),
      .DELAYED     (DELAYED)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (1'b1),
      .policy          (kgl_policy_e'(POLICY)),
      .window          (COINC_WINDOW_W'(WINDOW)),
      .energy_low      ('0),
      .energy_high     ('1),
      .pair_map        ('1),
      .position        (1'b0),
      .gap_enable      (1'b0),
      .gaps            ('0),
      .in_valid        (in_valid),
      .in_ready        (in_ready),
      .in_single       (in_single),
      .in_copy         (in_copy),
      .in_time         (in_time),
      .in_progress     (progress),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out_record      (record),
      .event_killed    (killed),
      .event_withheld  (withheld),
      .event_overflow  (overflow),
      .decided_progress(decided_progress),
      .idle            (idle)
  );

  assign in_single = '{
          time_stamp: stream_single.time_stamp,
          block: RING_BLOCK_W'(stream_single.block),
          crystal: stream_single.crystal,
          energy: stream_single.energy,
          flags: stream_single.flags
      };

  // Candidates between single A (row) and single B (column). In the prompt
  // window both are originals, A the earlier. In the delayed window A is the
  // copy, and only pairs in block order are listed.
  logic      [SINGLES-1:0][SINGLES-1:0] candidate;
  logic      [SINGLES-1:0][SINGLES-1:0] listed;
  logic      [SINGLES-1:0][SINGLES-1:0] expected;
  kgl_time_t [SINGLES-1:0]              times;

  for (genvar single = 0; single < SINGLES; single++) begin : g_time
    assign times[single] = kgl_time_t'(64) + kgl_time_t'(STEP) * kgl_time_t'(steps[single]);
  end

  always_comb begin
    for (int a = 0; a < int'(SINGLES); a++) begin
      for (int b = 0; b < int'(SINGLES); b++) begin
        int offset;
        offset = (int'(steps[b]) - int'(steps[a])) * int'(STEP) - int'(DELAY);
        if (!DELAYED && b < a) begin
          offset = -offset;
        end
        candidate[a][b] = (DELAYED ? copy_taken[a] : taken[a]) && taken[b] &&
            (blocks[a] != blocks[b]) && (offset >= -int'(WINDOW)) && (offset <= int'(WINDOW));
        listed[a][b] = DELAYED ? (blocks[a] < blocks[b]) : (a < b);
      end
    end
  end

  kgl_formal_policy #(
      .POLICY(POLICY),
      .ROWS  (SINGLES),
      .COLS  (SINGLES)
  ) u_policy (
      .candidate (candidate),
      .row_energy(energies),
      .col_energy(energies),
      .reported  (expected)
  );

  // Records against the reference, in stream order of the later item and
  // then of the earlier
  logic                            sent;
  logic [  SEQ_W-1:0]              record_a;
  logic [  SEQ_W-1:0]              record_b;
  logic                            record_known;
  logic                            record_fields;
  logic [PLACE_W-1:0]              place_a;
  logic [PLACE_W-1:0]              record_later;
  logic [PLACE_W-1:0]              record_earlier;
  logic [SINGLES-1:0][SINGLES-1:0] owed;
  logic [SINGLES-1:0][SINGLES-1:0] counted;

  assign sent = out_valid && out_ready;
  assign record_a = record.single_a.crystal[SEQ_W-1:0];
  assign record_b = record.single_b.crystal[SEQ_W-1:0];
  assign record_known = (int'(record_a) < int'(SINGLES)) && (int'(record_b) < int'(SINGLES)) &&
      (DELAYED || (record_a < record_b));
  assign record_fields = (record.single_a.time_stamp == times[record_a]) &&
      (record.single_b.time_stamp == times[record_b]) &&
      (record.single_a.block == RING_BLOCK_W'(blocks[record_a])) &&
      (record.single_b.block == RING_BLOCK_W'(blocks[record_b])) &&
      (record.single_a.energy == ENERGY_W'(energies[record_a])) &&
      (record.single_b.energy == ENERGY_W'(energies[record_b])) &&
      (record.delayed == DELAYED) &&
      (record.time_difference == DT_W'(times[record_b] - times[record_a] - kgl_time_t'(DELAY)));
  assign place_a = DELAYED ? copy_places[record_a] : places[record_a];
  assign record_later = (place_a > places[record_b]) ? place_a : places[record_b];
  assign record_earlier = (place_a > places[record_b]) ? places[record_b] : place_a;
  assign owed = listed & expected;
  assign counted = listed & candidate;

  kgl_formal_pairs #(
      .SINGLES(SINGLES),
      .KEY_W  (PLACE_W)
  ) u_pairs (
      .clk           (clk),
      .rst_n         (rst_n),
      .sent          (sent),
      .record_known  (record_known),
      .record_fields (record_fields),
      .record_a      (record_a),
      .record_b      (record_b),
      .record_later  (record_later),
      .record_earlier(record_earlier),
      .owed          (owed),
      .counted       (counted),
      .killed        (killed),
      .overflow      (overflow),
      .idle          (idle),
      .accepted      (accepted)
  );

  logic unused;
  assign unused = ^{running, withheld, decided_progress, stream_single.position_x,
                    stream_single.position_y};

endmodule
