// One two-way node of the merge tree.
// The node moves the earlier of its children's offered singles into its own
// two-entry FIFO, ties going to the left child, which holds the lower blocks.
// When only one child offers, its single may pass only if it is not later
// than the other child's bound, the earliest time that child can still
// produce. The node in turn reports a registered bound of its own.
module kgl_merge_node
  import kgl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Left child, lower block indices
    input  logic        left_valid,
    input  kgl_single_t left_single,
    output logic        left_take,
    input  logic        left_bound_blocked,
    input  kgl_time_t   left_bound_time,

    // Right child
    input  logic        right_valid,
    input  kgl_single_t right_single,
    output logic        right_take,
    input  logic        right_bound_blocked,
    input  kgl_time_t   right_bound_time,

    // Merged output and its bound
    output logic        out_valid,
    output kgl_single_t out_single,
    input  logic        out_ready,
    output logic        out_bound_blocked,
    output kgl_time_t   out_bound_time,
    output logic        out_empty
);

  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned SINGLE_W = $bits(kgl_single_t);

  logic                                   fifo_in_ready;
  logic                                   fifo_full_unused;
  logic        [$clog2(FIFO_DEPTH+1)-1:0] fifo_count_unused;
  logic                                   fifo_in_valid;
  kgl_single_t                            fifo_in_single;

  logic                                   left_not_after_right;
  logic                                   left_within_right_bound;
  logic                                   right_before_left_bound;
  logic                                   left_bound_first;

  logic                                   bound_blocked_q;
  kgl_time_t                              bound_time_q;

  // Order of the offered singles and bounds
  assign left_not_after_right = !time_before(right_single.time_stamp, left_single.time_stamp);
  assign left_within_right_bound = !right_bound_blocked && !time_before(
      right_bound_time, left_single.time_stamp
  );
  assign right_before_left_bound = !left_bound_blocked && time_before(
      right_single.time_stamp, left_bound_time
  );
  assign left_bound_first = time_before(left_bound_time, right_bound_time);

  // Selection
  always_comb begin
    left_take  = 1'b0;
    right_take = 1'b0;
    if (fifo_in_ready) begin
      if (left_valid && right_valid) begin
        left_take  = left_not_after_right;
        right_take = !left_not_after_right;
      end else if (left_valid) begin
        left_take = left_within_right_bound;
      end else if (right_valid) begin
        right_take = right_before_left_bound;
      end
    end
  end

  assign fifo_in_valid  = left_take || right_take;
  assign fifo_in_single = left_take ? left_single : right_single;

  kgl_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(SINGLE_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_single),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_single),
      .count    (fifo_count_unused),
      .full     (fifo_full_unused),
      .empty    (out_empty)
  );

  // Bound of this subtree
  // A bound taken from the children one cycle late is still a lower bound,
  // because the set of singles a subtree can still produce only shrinks and
  // new arrivals are never earlier than the horizon of the cycle they came.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_blocked_q <= 1'b1;
      bound_time_q    <= '0;
    end else if (out_valid) begin
      bound_blocked_q <= 1'b0;
      bound_time_q    <= out_single.time_stamp;
    end else begin
      bound_blocked_q <= left_bound_blocked || right_bound_blocked;
      bound_time_q    <= left_bound_first ? left_bound_time : right_bound_time;
    end
  end

  assign out_bound_blocked = bound_blocked_q;
  assign out_bound_time    = bound_time_q;

endmodule
