// Block scheduler of the singles-list class.
// Blocks take turns in cycles of rounds. Round r visits, in index order, the
// blocks whose weight is at least r and takes one single from each that has
// one waiting. We search the rest of this round, round r + 1 and round 1 side
// by side, so a single is taken in every cycle in which the output queue has
// room and some block has one. The chosen blocks wait in a two-entry queue for
// the class scheduler.
module kgl_egress_singles_sched
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS    = 16,
    parameter  int unsigned QUEUE_COUNT_W = 4,
    localparam int unsigned INDEX_W       = $clog2(NUM_BLOCKS)
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_BLOCKS-1:0][WEIGHT_W-1:0] weight,

    // Singles-list queues
    input  logic [NUM_BLOCKS-1:0][QUEUE_COUNT_W-1:0] unclaimed,
    output logic                                     sched_take,
    output logic [   INDEX_W-1:0]                    sched_take_block,

    // Next singles-list packet for the class scheduler
    output logic               head_valid,
    output logic [INDEX_W-1:0] head_block,
    input  logic               head_take
);

  localparam int unsigned NEXT_W = INDEX_W + 1;
  localparam logic [WEIGHT_W-1:0] FIRST_ROUND = WEIGHT_W'(1);

  // Round and the next block to visit in it
  logic [WEIGHT_W-1:0] round_q;
  logic [NEXT_W-1:0] next_q;

  logic [NUM_BLOCKS-1:0] waiting;
  logic [NUM_BLOCKS-1:0] in_round;
  logic [NUM_BLOCKS-1:0] above_round;
  logic [NUM_BLOCKS-1:0] not_visited;
  logic [NUM_BLOCKS-1:0] this_request;
  logic [NUM_BLOCKS-1:0] next_request;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      logic [WEIGHT_W-1:0] block_weight;
      block_weight   = (weight[b] == '0) ? FIRST_ROUND : weight[b];
      waiting[b]     = unclaimed[b] != '0;
      in_round[b]    = block_weight >= round_q;
      above_round[b] = block_weight > round_q;
      not_visited[b] = NEXT_W'(b) >= next_q;
    end
  end

  assign this_request = waiting & in_round & not_visited;
  assign next_request = waiting & above_round;

  // Three searches from block 0
  logic               this_found;
  logic [INDEX_W-1:0] this_index;
  logic               next_found;
  logic [INDEX_W-1:0] next_index;
  logic               any_waiting;
  logic [INDEX_W-1:0] first_index;

  kgl_egress_pick #(
      .N(NUM_BLOCKS)
  ) u_pick_this (
      .request(this_request),
      .start  ('0),
      .found  (this_found),
      .index  (this_index)
  );

  kgl_egress_pick #(
      .N(NUM_BLOCKS)
  ) u_pick_next (
      .request(next_request),
      .start  ('0),
      .found  (next_found),
      .index  (next_index)
  );

  kgl_egress_pick #(
      .N(NUM_BLOCKS)
  ) u_pick_first (
      .request(waiting),
      .start  ('0),
      .found  (any_waiting),
      .index  (first_index)
  );

  // Take
  logic                queue_ready;
  logic                send;
  logic [ INDEX_W-1:0] block;
  logic [WEIGHT_W-1:0] block_round;

  always_comb begin
    if (this_found) begin
      block       = this_index;
      block_round = round_q;
    end else if (next_found) begin
      block       = next_index;
      block_round = round_q + 1'b1;
    end else begin
      block       = first_index;
      block_round = FIRST_ROUND;
    end
  end

  assign send = queue_ready && any_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= FIRST_ROUND;
      next_q  <= '0;
    end else if (send) begin
      round_q <= block_round;
      next_q  <= NEXT_W'(block) + 1'b1;
    end
  end

  assign sched_take       = send;
  assign sched_take_block = block;

  // Chosen blocks
  logic [INDEX_W-1:0] queue_data;
  logic [        1:0] queue_count_unused;
  logic               queue_full_unused;
  logic               queue_empty_unused;

  kgl_fifo #(
      .DEPTH(2),
      .WIDTH(INDEX_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send),
      .in_ready (queue_ready),
      .in_data  (block),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data (queue_data),
      .count    (queue_count_unused),
      .full     (queue_full_unused),
      .empty    (queue_empty_unused)
  );

  assign head_block = queue_data;

endmodule
