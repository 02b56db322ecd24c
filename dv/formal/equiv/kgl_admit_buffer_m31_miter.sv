// Gold and gate kgl_admit_buffer on the same offers and pops
module kgl_admit_buffer_m31_miter
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS  = 16,
    parameter  int unsigned MERGE_DEPTH = 128,
    localparam int unsigned COUNT_W     = $clog2(MERGE_DEPTH) + 1,
    localparam int unsigned SUM_W       = COUNT_W + $clog2(NUM_BLOCKS)
) (
    input logic clk,
    input logic reset_request,

    input logic [NUM_BLOCKS-1:0][RESERVED_W-1:0] ctrl_buffer_reserved,
    input logic [NUM_BLOCKS-1:0][CAP_W-1:0] ctrl_buffer_cap,
    input logic admit_buffer_offer_valid,
    input kgl_single_t admit_buffer_offer,
    input logic merge_admit_pop_valid,
    input logic [BLOCK_W-1:0] merge_admit_pop_block,
    input logic merge_admit_release_valid,
    input logic [BLOCK_W-1:0] merge_admit_release_block
);

  // Reset in the first cycle, and at will later
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  typedef struct packed {
    logic accept;
    logic [NUM_BLOCKS-1:0] head_valid;
    kgl_single_t [NUM_BLOCKS-1:0] head;
    logic [NUM_BLOCKS-1:0] pending;
    logic empty;
  } buffer_outputs_t;

  buffer_outputs_t gold;
  buffer_outputs_t gate;

  kgl_admit_buffer #(
      .NUM_BLOCKS (NUM_BLOCKS),
      .MERGE_DEPTH(MERGE_DEPTH)
  ) u_gold (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_buffer_reserved     (ctrl_buffer_reserved),
      .ctrl_buffer_cap          (ctrl_buffer_cap),
      .admit_buffer_offer_valid (admit_buffer_offer_valid),
      .admit_buffer_offer       (admit_buffer_offer),
      .buffer_admit_accept      (gold.accept),
      .admit_merge_head_valid   (gold.head_valid),
      .admit_merge_head         (gold.head),
      .admit_merge_pending      (gold.pending),
      .merge_admit_pop_valid    (merge_admit_pop_valid),
      .merge_admit_pop_block    (merge_admit_pop_block),
      .merge_admit_release_valid(merge_admit_release_valid),
      .merge_admit_release_block(merge_admit_release_block),
      .buffer_admit_empty       (gold.empty)
  );

  kgl_admit_buffer_gate #(
      .NUM_BLOCKS (NUM_BLOCKS),
      .MERGE_DEPTH(MERGE_DEPTH)
  ) u_gate (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_buffer_reserved     (ctrl_buffer_reserved),
      .ctrl_buffer_cap          (ctrl_buffer_cap),
      .admit_buffer_offer_valid (admit_buffer_offer_valid),
      .admit_buffer_offer       (admit_buffer_offer),
      .buffer_admit_accept      (gate.accept),
      .admit_merge_head_valid   (gate.head_valid),
      .admit_merge_head         (gate.head),
      .admit_merge_pending      (gate.pending),
      .merge_admit_pop_valid    (merge_admit_pop_valid),
      .merge_admit_pop_block    (merge_admit_pop_block),
      .merge_admit_release_valid(merge_admit_release_valid),
      .merge_admit_release_block(merge_admit_release_block),
      .buffer_admit_empty       (gate.empty)
  );

  // The merge pops only a block that shows a head
  always_comb begin
    assume (!merge_admit_pop_valid || ((int'(merge_admit_pop_block) < int'(NUM_BLOCKS)) &&
        gold.head_valid[merge_admit_pop_block]));
  end

  // The merge releases only a single it has popped, so the charges then
  // exceed the entries
  always_comb begin
    assume (!merge_admit_release_valid || (u_gold.charged_total_q > u_gold.occupied_q));
  end

  // Same data state in both copies before the reset
  always_comb begin
    if (!started_q) begin
      assume (u_gold.next_q == u_gate.next_q);
      assume (u_gold.refill_entry_q == u_gate.refill_entry_q);
      assume (u_gold.head_q == u_gate.head_q);
      assume (u_gold.head_entry_q == u_gate.head_entry_q);
      assume (u_gold.second_q == u_gate.second_q);
      assume (u_gold.second_entry_q == u_gate.second_entry_q);
    end
  end

  // The RAMs are the same in both copies and see the same requests (checked
  // below), so they return the same read data
  always_comb begin
    assume (u_gold.ram_rd_data == u_gate.ram_rd_data);
  end

  assert property (@(posedge clk) u_gold.accept == u_gate.accept);
  assert property (@(posedge clk) u_gold.alloc_entry == u_gate.alloc_entry);
  assert property (@(posedge clk) u_gold.chain_read == u_gate.chain_read);
  assert property (@(posedge clk) u_gold.chain_read_entry == u_gate.chain_read_entry);

  // Outputs
  assert property (@(posedge clk) gold == gate);

  // State stays in step
  assert property (@(posedge clk) u_gold.occupancy_q == u_gate.occupancy_q);
  assert property (@(posedge clk) u_gold.charged_q == u_gate.charged_q);
  assert property (@(posedge clk) u_gold.charged_total_q == u_gate.charged_total_q);
  assert property (@(posedge clk) u_gold.shared_held_q == u_gate.shared_held_q);
  assert property (@(posedge clk) u_gold.head_valid_q == u_gate.head_valid_q);
  assert property (@(posedge clk) u_gold.head_q == u_gate.head_q);
  assert property (@(posedge clk) u_gold.head_entry_q == u_gate.head_entry_q);
  assert property (@(posedge clk) u_gold.second_valid_q == u_gate.second_valid_q);
  assert property (@(posedge clk) u_gold.second_q == u_gate.second_q);
  assert property (@(posedge clk) u_gold.second_entry_q == u_gate.second_entry_q);
  assert property (@(posedge clk) u_gold.refill_q == u_gate.refill_q);
  assert property (@(posedge clk) u_gold.refill_entry_q == u_gate.refill_entry_q);
  assert property (@(posedge clk) u_gold.chain_first_q == u_gate.chain_first_q);
  assert property (@(posedge clk) u_gold.chain_last_q == u_gate.chain_last_q);
  assert property (@(posedge clk) u_gold.next_q == u_gate.next_q);
  assert property (@(posedge clk) u_gold.fresh_q == u_gate.fresh_q);
  assert property (@(posedge clk) u_gold.free_count_q == u_gate.free_count_q);
  assert property (@(posedge clk) u_gold.free_first_q == u_gate.free_first_q);
  assert property (@(posedge clk) u_gold.free_last_q == u_gate.free_last_q);
  assert property (@(posedge clk) u_gold.occupied_q == u_gate.occupied_q);
  assert property (@(posedge clk) u_gold.shared_q == u_gate.shared_q);
  assert property (@(posedge clk) u_gold.reserved_group_q == u_gate.reserved_group_q);
  assert property (@(posedge clk) u_gold.pool_q == u_gate.pool_q);

  // Block counts add up to the total, which stays within the depth, and a
  // block that shows a head holds at least one single. Without these an
  // unreachable count of all ones would let the gate's sum wrap to zero.
  // We add the counts as a tree, because the solver closes the induction
  // step sooner on a tree than on a chain of adds.
  logic [2*NUM_BLOCKS-2:0][SUM_W-1:0] sum_tree;
  logic [SUM_W-1:0] occupancy_sum;

  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      sum_tree[NUM_BLOCKS-1+block] = SUM_W'(u_gold.occupancy_q[block]);
    end
    for (int node = int'(NUM_BLOCKS) - 2; node >= 0; node--) begin
      sum_tree[node] = sum_tree[2*node+1] + sum_tree[2*node+2];
    end
  end

  assign occupancy_sum = sum_tree[0];

  // A write checks the charged total, which covers the entries
  assert property (@(posedge clk) occupancy_sum == SUM_W'(u_gold.occupied_q));
  assert property (@(posedge clk) u_gold.occupied_q <= u_gold.charged_total_q);
  assert property (@(posedge clk) u_gold.charged_total_q <= COUNT_W'(MERGE_DEPTH));

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    assert property (@(posedge clk) !u_gold.head_valid_q[block] ||
        (u_gold.occupancy_q[block] != '0));
  end

endmodule
