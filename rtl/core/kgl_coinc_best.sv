// Highest-energy entry of a window array, two tree levels per stage.
// Equal energies go to the entry that came first in merged order, which is
// the lower sequence number modulo the wrap of the ring.
module kgl_coinc_best
  import kgl_pkg::*;
#(
    parameter  int unsigned ENTRIES = 16,
    parameter  int unsigned TAG_W   = 4,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned SEQ_W   = INDEX_W + 1,
    localparam int unsigned LEVELS  = INDEX_W,
    localparam int unsigned STAGES  = (LEVELS + 1) / 2
) (
    input logic clk,
    input logic rst_n,

    input logic                             in_valid,
    input logic [  TAG_W-1:0]               in_tag,
    input logic [ENTRIES-1:0]               in_mask,
    input logic [ENTRIES-1:0][ENERGY_W-1:0] in_energy,
    input logic [ENTRIES-1:0][   SEQ_W-1:0] in_seq,

    output logic                out_valid,
    output logic [   TAG_W-1:0] out_tag,
    output logic                out_found,
    output logic [ INDEX_W-1:0] out_index,
    output logic [ENERGY_W-1:0] out_energy
);

  typedef struct packed {
    logic                found;
    logic [ENERGY_W-1:0] energy;
    logic [SEQ_W-1:0]    seq;
    logic [INDEX_W-1:0]  index;
  } candidate_t;

  function automatic candidate_t pick(input candidate_t first, input candidate_t second);
    logic [SEQ_W-1:0] seq_difference;
    seq_difference = first.seq - second.seq;
    if (!second.found) begin
      return first;
    end else if (!first.found) begin
      return second;
    end else if (first.energy != second.energy) begin
      return (first.energy > second.energy) ? first : second;
    end else begin
      return seq_difference[SEQ_W-1] ? first : second;
    end
  endfunction

  candidate_t [ENTRIES-1:0]            leaf;
  logic       [ STAGES-1:0]            valid_q;
  logic       [ STAGES-1:0][TAG_W-1:0] tag_q;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_leaf
    assign leaf[entry].found  = in_mask[entry];
    assign leaf[entry].energy = in_energy[entry];
    assign leaf[entry].seq    = in_seq[entry];
    assign leaf[entry].index  = INDEX_W'(entry);
  end

  // Tree levels
  // Each stage reduces up to two levels and registers the survivors in its
  // own packed array, so synthesis keeps them as flops.
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned IN_COUNT = ENTRIES >> (2 * stage);
    localparam int unsigned MID_COUNT = (IN_COUNT > 1) ? IN_COUNT / 2 : 1;
    localparam int unsigned OUT_COUNT = (MID_COUNT > 1) ? MID_COUNT / 2 : 1;
    localparam bit TWO_LEVELS = (2 * stage + 2) <= LEVELS;

    candidate_t                 source   [ IN_COUNT];
    candidate_t                 middle   [MID_COUNT];
    candidate_t                 result   [OUT_COUNT];
    candidate_t [OUT_COUNT-1:0] result_q;

    for (genvar entry = 0; entry < IN_COUNT; entry++) begin : g_source
      if (stage == 0) begin : g_leaf_source
        assign source[entry] = leaf[entry];
      end else begin : g_stage_source
        assign source[entry] = g_stage[stage-1].result_q[entry];
      end
    end

    for (genvar entry = 0; entry < MID_COUNT; entry++) begin : g_middle
      assign middle[entry] = pick(source[2*entry], source[2*entry+1]);
    end

    for (genvar entry = 0; entry < OUT_COUNT; entry++) begin : g_result
      if (TWO_LEVELS) begin : g_two
        assign result[entry] = pick(middle[2*entry], middle[2*entry+1]);
      end else begin : g_one
        assign result[entry] = middle[entry];
      end
    end

    always_ff @(posedge clk) begin
      for (int entry = 0; entry < int'(OUT_COUNT); entry++) begin
        result_q[entry] <= result[entry];
      end
    end

    logic             valid_source;
    logic [TAG_W-1:0] tag_source;

    if (stage == 0) begin : g_first
      assign valid_source = in_valid;
      assign tag_source   = in_tag;
    end else begin : g_later
      assign valid_source = valid_q[stage-1];
      assign tag_source   = tag_q[stage-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[stage] <= 1'b0;
      end else begin
        valid_q[stage] <= valid_source;
      end
    end

    always_ff @(posedge clk) begin
      tag_q[stage] <= tag_source;
    end
  end

  assign out_valid  = valid_q[STAGES-1];
  assign out_tag    = tag_q[STAGES-1];
  assign out_found  = g_stage[STAGES-1].result_q[0].found;
  assign out_index  = g_stage[STAGES-1].result_q[0].index;
  assign out_energy = g_stage[STAGES-1].result_q[0].energy;

endmodule
