// Timestamp merge
// Each block head is popped into a leaf slot of the merge, one pop per cycle,
// and a slot offers its single once the sample count is below the horizon.
// A binary tree of two-way nodes, one level per stage with a small FIFO in
// every node, merges the slots on (time, block). A node lets a single pass
// only when the other side's bound shows nothing earlier can still come, so
// singles stream at one per cycle and a block whose next head is not yet
// visible holds exactly the nodes that need it. The root bound gives the
// progress.
module kgl_merge
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    input kgl_count_t ctrl_merge_horizon,

    // Block heads
    input logic [NUM_BLOCKS-1:0] admit_merge_head_valid,
    input kgl_single_t [NUM_BLOCKS-1:0] admit_merge_head,
    input logic [NUM_BLOCKS-1:0] admit_merge_pending,
    output logic merge_admit_pop_valid,
    output logic [BLOCK_W-1:0] merge_admit_pop_block,

    // Merged singles to kgl_coinc, which may stall
    output logic merge_coinc_single_valid,
    output kgl_single_t merge_coinc_single,
    input logic coinc_merge_single_ready,
    output kgl_time_t merge_coinc_progress,

    // Copy of every released single for the singles list
    output logic merge_egress_single_valid,
    output kgl_single_t merge_egress_single,

    output logic merge_ctrl_idle
);

  localparam int unsigned LEVELS = $clog2(NUM_BLOCKS);
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned NODES = 2 * LEAVES;
  localparam int unsigned INDEX_W = $clog2(NUM_BLOCKS);

  // Tree wiring, heap order: node 1 is the root and leaf b sits at LEAVES + b
  logic                         tree_valid           [ NODES];
  kgl_single_t                  tree_single          [ NODES];
  logic                         tree_take            [ NODES];
  logic                         tree_bound_blocked   [ NODES];
  kgl_time_t                    tree_bound_time      [ NODES];
  logic        [    LEAVES-1:0] node_empty;

  // Leaf slots
  logic        [    LEAVES-1:0] slot_valid_q;
  logic        [    LEAVES-1:0] slot_eligible_q;
  kgl_single_t                  slot_q               [LEAVES];
  logic        [    LEAVES-1:0] leaf_bound_blocked_q;
  kgl_time_t                    leaf_bound_time_q    [LEAVES];

  logic        [NUM_BLOCKS-1:0] pop_request;
  logic        [NUM_BLOCKS-1:0] pop_grant;
  logic        [   INDEX_W-1:0] pop_index;
  logic                         pop_any;
  logic                         pop_valid_q;
  logic        [   BLOCK_W-1:0] pop_block_q;

  kgl_time_t                    horizon_time;
  logic                         active_q;

  // Progress
  localparam int unsigned SETTLE_CYCLES = LEVELS + 3;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  kgl_count_t                 horizon_q;
  logic                       horizon_jump;
  logic        [SETTLE_W-1:0] settle_q;
  logic                       progress_candidate_valid_q;
  kgl_time_t                  progress_candidate_q;
  logic                       empty_q;
  kgl_count_t                 horizon_before_q;
  kgl_time_t                  progress_q;
  logic                       egress_valid_q;
  kgl_single_t                egress_single_q;
  logic                       idle_q;

  assign horizon_time = {ctrl_merge_horizon, FRACTION_W'(0)};

  // Pops into empty slots, none in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign pop_request = active_q ? admit_merge_head_valid & ~slot_valid_q[NUM_BLOCKS-1:0] : '0;

  kgl_rr_arb #(
      .N(NUM_BLOCKS)
  ) u_pop_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (pop_request),
      .grant       (pop_grant),
      .grant_index (pop_index),
      .grant_valid (pop_any),
      .grant_accept(1'b1)
  );

  // Registered pop
  // The pop reaches admission a cycle after the grant, so its head moves a
  // cycle later too. The granted leaf holds the single in its slot by then,
  // so the stale head is never requested again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid_q <= 1'b0;
      pop_block_q <= '0;
    end else begin
      pop_valid_q <= pop_any;
      if (pop_any) begin
        pop_block_q <= BLOCK_W'(pop_index);
      end
    end
  end

  assign merge_admit_pop_valid = pop_valid_q;
  assign merge_admit_pop_block = pop_block_q;

  // Leaf slots
  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    logic        head_valid;
    logic        head_pending;
    kgl_single_t head;
    logic        load;
    logic        head_eligible;
    logic        slot_eligible_now;

    if (leaf < NUM_BLOCKS) begin : g_block
      assign head_valid   = admit_merge_head_valid[leaf];
      assign head_pending = admit_merge_pending[leaf];
      assign head         = admit_merge_head[leaf];
      assign load         = pop_grant[leaf];
    end else begin : g_pad
      assign head_valid   = 1'b0;
      assign head_pending = 1'b0;
      assign head         = '0;
      assign load         = 1'b0;
    end

    assign head_eligible = count_before(
        head.time_stamp[TIME_W-1-:SAMPLE_COUNT_W], ctrl_merge_horizon
    );
    assign slot_eligible_now = count_before(
        slot_q[leaf].time_stamp[TIME_W-1-:SAMPLE_COUNT_W], ctrl_merge_horizon
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[leaf]    <= 1'b0;
        slot_eligible_q[leaf] <= 1'b0;
      end else if (load) begin
        slot_valid_q[leaf]    <= 1'b1;
        slot_eligible_q[leaf] <= head_eligible;
      end else if (tree_take[LEAVES+leaf]) begin
        slot_valid_q[leaf]    <= 1'b0;
        slot_eligible_q[leaf] <= 1'b0;
      end else if (slot_valid_q[leaf]) begin
        slot_eligible_q[leaf] <= slot_eligible_q[leaf] || slot_eligible_now;
      end
    end

    always_ff @(posedge clk) begin
      if (load) begin
        slot_q[leaf] <= head;
      end
    end

    // Leaf bound
    // A pending block whose head is not visible yet blocks the bound, because
    // its next single can be as early as the one just popped allows.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        leaf_bound_blocked_q[leaf] <= 1'b1;
        leaf_bound_time_q[leaf]    <= '0;
      end else if (slot_valid_q[leaf]) begin
        leaf_bound_blocked_q[leaf] <= 1'b0;
        leaf_bound_time_q[leaf]    <= slot_q[leaf].time_stamp;
      end else if (head_valid) begin
        leaf_bound_blocked_q[leaf] <= 1'b0;
        leaf_bound_time_q[leaf]    <= head.time_stamp;
      end else begin
        leaf_bound_blocked_q[leaf] <= head_pending;
        leaf_bound_time_q[leaf]    <= horizon_time;
      end
    end

    assign tree_valid[LEAVES+leaf]         = slot_valid_q[leaf] && slot_eligible_q[leaf];
    assign tree_single[LEAVES+leaf]        = slot_q[leaf];
    assign tree_bound_blocked[LEAVES+leaf] = leaf_bound_blocked_q[leaf];
    assign tree_bound_time[LEAVES+leaf]    = leaf_bound_time_q[leaf];
  end

  // Merge tree
  for (genvar node = 1; node < LEAVES; node++) begin : g_node
    kgl_merge_node u_node (
        .clk                (clk),
        .rst_n              (rst_n),
        .left_valid         (tree_valid[2*node]),
        .left_single        (tree_single[2*node]),
        .left_take          (tree_take[2*node]),
        .left_bound_blocked (tree_bound_blocked[2*node]),
        .left_bound_time    (tree_bound_time[2*node]),
        .right_valid        (tree_valid[2*node+1]),
        .right_single       (tree_single[2*node+1]),
        .right_take         (tree_take[2*node+1]),
        .right_bound_blocked(tree_bound_blocked[2*node+1]),
        .right_bound_time   (tree_bound_time[2*node+1]),
        .out_valid          (tree_valid[node]),
        .out_single         (tree_single[node]),
        .out_ready          (tree_take[node]),
        .out_bound_blocked  (tree_bound_blocked[node]),
        .out_bound_time     (tree_bound_time[node]),
        .out_empty          (node_empty[node])
    );
  end

  // Unused heap slot 0
  assign tree_valid[0]            = 1'b0;
  assign tree_take[0]             = 1'b0;
  assign tree_single[0]           = '0;
  assign tree_bound_blocked[0]    = 1'b1;
  assign tree_bound_time[0]       = '0;
  assign node_empty[0]            = 1'b1;

  // Root to kgl_coinc
  assign tree_take[1]             = coinc_merge_single_ready;
  assign merge_coinc_single_valid = tree_valid[1];
  assign merge_coinc_single       = tree_single[1];

  // Singles-list copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_valid_q <= 1'b0;
    end else begin
      egress_valid_q <= tree_valid[1] && coinc_merge_single_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid[1] && coinc_merge_single_ready) begin
      egress_single_q <= tree_single[1];
    end
  end

  assign merge_egress_single_valid = egress_valid_q;
  assign merge_egress_single = egress_single_q;

  // Horizon loads
  // A sync can move the horizon anywhere, and bounds still in the tree
  // then belong to the old time base. Candidates are ignored until every
  // level has been refreshed.
  assign horizon_jump = (ctrl_merge_horizon != horizon_q) &&
      (ctrl_merge_horizon != horizon_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_q <= '0;
      settle_q  <= SETTLE_W'(SETTLE_CYCLES);
    end else begin
      horizon_q <= ctrl_merge_horizon;
      if (horizon_jump) begin
        settle_q <= SETTLE_W'(SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // Progress
  // Everything before the root bound has been released, so the bound less
  // one is a progress. Taken late it may lag the last one sent, and only a
  // later value replaces it. With nothing buffered anywhere, the horizon
  // itself is used, which also follows a time base loaded by a sync.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_candidate_valid_q <= 1'b0;
      progress_candidate_q       <= '0;
      empty_q                    <= 1'b1;
      horizon_before_q           <= '0;
      progress_q                 <= '0;
    end else begin
      progress_candidate_valid_q <= !tree_bound_blocked[1] && (settle_q == '0);
      progress_candidate_q <= tree_bound_time[1] - 1'b1;
      empty_q <= !(|slot_valid_q) && (&node_empty) && !(|admit_merge_head_valid) &&
          !(|admit_merge_pending);
      horizon_before_q <= ctrl_merge_horizon - 1'b1;
      if (empty_q) begin
        progress_q <= {horizon_before_q, {FRACTION_W{1'b1}}};
      end else if (progress_candidate_valid_q && time_before(
              progress_q, progress_candidate_q
          )) begin
        progress_q <= progress_candidate_q;
      end
    end
  end

  assign merge_coinc_progress = progress_q;

  // Idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !(|slot_valid_q) && (&node_empty) && !egress_valid_q;
    end
  end

  assign merge_ctrl_idle = idle_q;

endmodule
