// kgl_egress_singles_sched at four blocks under free arrivals, weights and drain
module kgl_egress_singles_top
  import kgl_pkg::*;
(
    input logic                     clk,
    input logic [3:0][WEIGHT_W-1:0] weight,
    input logic [3:0]               arrive,
    input logic                     head_take
);

  localparam int unsigned NUM_BLOCKS = 4;
  localparam int unsigned INDEX_W = 2;
  localparam int unsigned NEXT_W = INDEX_W + 1;
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned SHARE_W = WEIGHT_W + INDEX_W + 1;

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

  // Unclaimed singles per block, up to three
  logic [NUM_BLOCKS-1:0][COUNT_W-1:0] unclaimed_q;
  logic                               take;
  logic [   INDEX_W-1:0]              take_block;
  logic                               head_valid;
  logic [   INDEX_W-1:0]              head_block;

  kgl_egress_singles_sched #(
      .NUM_BLOCKS   (NUM_BLOCKS),
      .QUEUE_COUNT_W(COUNT_W)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .weight          (weight),
      .unclaimed       (unclaimed_q),
      .sched_take      (take),
      .sched_take_block(take_block),
      .head_valid      (head_valid),
      .head_block      (head_block),
      .head_take       (head_take)
  );

  logic [NUM_BLOCKS-1:0] waiting;
  logic [NUM_BLOCKS-1:0] taken;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      waiting[b] = unclaimed_q[b] != '0;
      taken[b]   = take && take_block == INDEX_W'(b);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unclaimed_q <= '0;
    end else begin
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        unclaimed_q[b] <= unclaimed_q[b] + COUNT_W'(arrive[b] && unclaimed_q[b] != '1) -
            COUNT_W'(taken[b]);
      end
    end
  end

  // Takes of each other block since a block's single began to wait. A weight
  // change restarts every count.
  localparam int unsigned PAIR_W = WEIGHT_W + 1;

  logic [NUM_BLOCKS-1:0][  WEIGHT_W-1:0]             weight_last_q;
  logic [NUM_BLOCKS-1:0][  WEIGHT_W-1:0]             share;
  logic [NUM_BLOCKS-1:0][   SHARE_W-1:0]             others_share;
  logic                                              weight_changed;
  logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0][PAIR_W-1:0] pair_before;
  logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0][PAIR_W-1:0] pair;
  logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0][PAIR_W-1:0] pair_q;
  logic [NUM_BLOCKS-1:0][   SHARE_W-1:0]             passed;

  // The sum of the other weights is added up directly. With a subtraction
  // from the total the induction step had not finished after 20 minutes.
  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      share[b] = (weight[b] == '0) ? WEIGHT_W'(1) : weight[b];
    end
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      others_share[b] = '0;
      for (int j = 0; j < int'(NUM_BLOCKS); j++) begin
        if (j != b) begin
          others_share[b] = others_share[b] + SHARE_W'(share[j]);
        end
      end
    end
  end

  assign weight_changed = weight != weight_last_q;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      passed[b] = '0;
      for (int j = 0; j < int'(NUM_BLOCKS); j++) begin
        pair_before[b][j] = (weight_changed || j == b) ? '0 : pair_q[b][j];
        pair[b][j] = pair_before[b][j] + PAIR_W'(j != b && taken[j]);
        if (j != b) begin
          passed[b] = passed[b] + SHARE_W'(pair[b][j]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_last_q <= '0;
      pair_q        <= '0;
    end else begin
      weight_last_q <= weight;
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        pair_q[b] <= (!waiting[b] || taken[b]) ? '0 : pair[b];
      end
    end
  end

  // Most takes block j can still get before a waiting block b. In its own
  // round b is reached first. Otherwise j may finish this round and, if b
  // waits for round r + 1, take that round up to b, or else take every round
  // up to its weight and then round 1 up to b.
  logic [WEIGHT_W-1:0] round;
  logic [  NEXT_W-1:0] next;

  assign round = u_sched.round_q;
  assign next  = u_sched.next_q;

  function automatic logic [PAIR_W-1:0] still_due(input int unsigned b, input int unsigned j,
                                                  input logic [WEIGHT_W-1:0] share_b,
                                                  input logic [WEIGHT_W-1:0] share_j);
    logic this_round;
    this_round = NEXT_W'(j) >= next && share_j >= round;
    if (share_b >= round && NEXT_W'(b) >= next) begin
      return PAIR_W'(this_round && j < b);
    end else if (share_b > round) begin
      return PAIR_W'(this_round) + PAIR_W'(j < b && share_j > round);
    end else begin
      return PAIR_W'(this_round) + PAIR_W'(j < b) +
          ((share_j > round) ? PAIR_W'(share_j - round) : '0);
    end
  endfunction

  logic [NUM_BLOCKS-1:0] bound_kept;
  logic [NUM_BLOCKS-1:0] due_kept;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      bound_kept[b] = !waiting[b] || passed[b] <= others_share[b];
      due_kept[b]   = 1'b1;
      for (int j = 0; j < int'(NUM_BLOCKS); j++) begin
        logic [SHARE_W-1:0] due;
        due = SHARE_W'(pair_before[b][j]) + SHARE_W'(still_due(b, j, share[b], share[j]));
        if (j != b && waiting[b] && due > SHARE_W'(share[j])) begin
          due_kept[b] = 1'b0;
        end
      end
    end
  end

  // Takes only of a waiting block, whenever the queue has room
  a_take_waiting :
  assert property (@(posedge clk) !rst_n || !take || waiting[take_block]);

  a_take_work_conserving :
  assert property (@(posedge clk) !rst_n || take == (u_sched.queue_ready && waiting != '0));

  // Service bound of a waiting single
  a_service_bound :
  assert property (@(posedge clk) !rst_n || bound_kept == '1);

  // Inductive strengthening: each other block's takes so far plus those still
  // due stay within its own weight
  a_service_due :
  assert property (@(posedge clk) !rst_n || due_kept == '1);

  a_round_legal :
  assert property (@(posedge clk) !rst_n || (round != '0 && next <= NEXT_W'(NUM_BLOCKS)));

endmodule
