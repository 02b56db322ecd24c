// Block scheduler of the singles-list class.
// A deficit round robin over the blocks in index order. Every single is two
// beats and a quantum of 8 * weight beats is even, so a visit simply sends up
// to 4 * weight singles and never carries a deficit into the next round. The
// chosen blocks wait in a two-entry queue for the class scheduler.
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

  localparam int unsigned SENDS_W = WEIGHT_W + 2;
  localparam logic [INDEX_W-1:0] LAST_BLOCK = INDEX_W'(NUM_BLOCKS - 1);

  // The pointer is loaded from a one-hot pick of every block. Yosys would take
  // it for a state machine and walk all those inputs, so FSM extraction is off.
  (* fsm_encoding = "none" *)
  logic [   INDEX_W-1:0] pointer_q;
  logic                  visiting_q;
  logic [   SENDS_W-1:0] sends_left_q;

  logic [NUM_BLOCKS-1:0] available;
  logic                  pick_found;
  logic [   INDEX_W-1:0] pick_index;
  logic                  step;
  logic                  send;
  logic [   INDEX_W-1:0] block;
  logic [   SENDS_W-1:0] sends_left;
  logic [  WEIGHT_W-1:0] block_weight;
  logic                  stay;
  logic [   INDEX_W-1:0] block_after;
  logic                  queue_ready;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      available[b] = unclaimed[b] != '0;
    end
  end

  kgl_egress_pick #(
      .N(NUM_BLOCKS)
  ) u_pick (
      .request(available),
      .start  (pointer_q),
      .found  (pick_found),
      .index  (pick_index)
  );

  // Visit step
  assign step = queue_ready;
  assign block = visiting_q ? pointer_q : pick_index;
  assign block_weight = (weight[block] == '0) ? WEIGHT_W'(1) : weight[block];
  assign sends_left = visiting_q ? sends_left_q : {block_weight, 2'b00};
  assign send = step && (visiting_q ? available[pointer_q] : pick_found);
  assign stay = (sends_left > SENDS_W'(1)) && (unclaimed[block] > QUEUE_COUNT_W'(1));
  assign block_after = (block == LAST_BLOCK) ? '0 : block + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q    <= '0;
      visiting_q   <= 1'b0;
      sends_left_q <= '0;
    end else if (step) begin
      if (send && stay) begin
        pointer_q    <= block;
        visiting_q   <= 1'b1;
        sends_left_q <= sends_left - 1'b1;
      end else if (send || visiting_q) begin
        pointer_q  <= block_after;
        visiting_q <= 1'b0;
      end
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
