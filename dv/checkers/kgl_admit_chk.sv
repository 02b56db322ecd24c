// Bound checker of kgl_admit
module kgl_admit_chk
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS  = 16,
    parameter  int unsigned MERGE_DEPTH = 128,
    localparam int unsigned INDEX_W     = $clog2(MERGE_DEPTH),
    localparam int unsigned COUNT_W     = INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,

    input kgl_count_t ctrl_admit_horizon,
    input kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_admit_share_cfg,
    input logic build_admit_single_valid,

    input logic [NUM_BLOCKS-1:0] admit_merge_head_valid,
    input kgl_single_t [NUM_BLOCKS-1:0] admit_merge_head,
    input logic [NUM_BLOCKS-1:0] admit_merge_pending,
    input logic merge_admit_pop_valid,
    input logic [BLOCK_W-1:0] merge_admit_pop_block,
    input kgl_single_event_t admit_ctrl_event,
    input logic admit_ctrl_idle,

    // Buffer internals
    input logic buffer_offer_valid,
    input logic buffer_accept,
    input logic [BLOCK_W-1:0] buffer_offer_block,
    input logic [INDEX_W-1:0] buffer_alloc_entry,
    input logic [INDEX_W-1:0] buffer_release_entry,
    input logic [COUNT_W-1:0] buffer_fresh,
    input logic [COUNT_W-1:0] buffer_free_count,
    input logic [COUNT_W-1:0] buffer_occupied,
    input logic [NUM_BLOCKS-1:0][COUNT_W-1:0] buffer_occupancy,
    input logic [COUNT_W-1:0] buffer_charged_total,
    input logic [NUM_BLOCKS-1:0][COUNT_W-1:0] buffer_charged,
    input logic [NUM_BLOCKS-1:0] buffer_second_valid,
    input kgl_single_t [NUM_BLOCKS-1:0] buffer_second
);

  localparam int unsigned BLOCK_INDEX_W = $clog2(NUM_BLOCKS);
  localparam int unsigned LATENCY = 8;

  logic [MERGE_DEPTH-1:0] held_q;
  logic [LATENCY-1:0] single_history_q;
  kgl_count_t horizon_q;
  logic [COUNT_W:0] free_total;
  logic [COUNT_W+BLOCK_INDEX_W:0] occupancy_sum;
  logic [COUNT_W+BLOCK_INDEX_W:0] charged_sum;
  logic [BLOCK_INDEX_W-1:0] pop_block;
  logic [BLOCK_INDEX_W-1:0] offer_block;
  kgl_count_t horizon_step;
  logic offer_within_limits;
  logic offer_below_reserved;
  logic [RESERVED_W+BLOCK_INDEX_W:0] reserved_sum;

  assign pop_block = BLOCK_INDEX_W'(merge_admit_pop_block);
  assign offer_block = BLOCK_INDEX_W'(buffer_offer_block);
  assign free_total = (COUNT_W + 1)'(MERGE_DEPTH) - (COUNT_W + 1)'(buffer_fresh) +
      (COUNT_W + 1)'(buffer_free_count);
  assign horizon_step = ctrl_admit_horizon - horizon_q;
  assign offer_within_limits =
      (32'(buffer_charged[offer_block]) < 32'(ctrl_admit_share_cfg[offer_block].reserved)) ||
      (32'(buffer_charged[offer_block]) < 32'(ctrl_admit_share_cfg[offer_block].cap));

  assign offer_below_reserved =
      32'(buffer_charged[offer_block]) < 32'(ctrl_admit_share_cfg[offer_block].reserved);

  always_comb begin
    reserved_sum = '0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      reserved_sum = reserved_sum + (RESERVED_W + BLOCK_INDEX_W + 1)'(ctrl_admit_share_cfg[block].reserved);
    end
  end

  always_comb begin
    occupancy_sum = '0;
    charged_sum   = '0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      occupancy_sum = occupancy_sum + (COUNT_W + BLOCK_INDEX_W + 1)'(buffer_occupancy[block]);
      charged_sum   = charged_sum + (COUNT_W + BLOCK_INDEX_W + 1)'(buffer_charged[block]);
    end
  end

  // Entries held by a block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (buffer_accept) begin
        held_q[buffer_alloc_entry] <= 1'b1;
      end
      if (merge_admit_pop_valid) begin
        held_q[buffer_release_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_history_q <= '0;
      horizon_q <= '0;
    end else begin
      single_history_q <= {single_history_q[LATENCY-2:0], build_admit_single_valid};
      horizon_q <= ctrl_admit_horizon;
    end
  end

  // Owner of each held entry, and each block's entries in the order taken
  logic [MERGE_DEPTH-1:0][BLOCK_INDEX_W-1:0] owner_q;
  logic [NUM_BLOCKS-1:0][MERGE_DEPTH-1:0][INDEX_W-1:0] order_q;
  logic [NUM_BLOCKS-1:0][INDEX_W-1:0] order_first_q;
  logic [NUM_BLOCKS-1:0][INDEX_W-1:0] order_last_q;
  logic [NUM_BLOCKS-1:0] released_valid_q;
  kgl_time_t [NUM_BLOCKS-1:0] released_time_q;
  logic accept_q;

  always_ff @(posedge clk) begin
    if (buffer_accept) begin
      owner_q[buffer_alloc_entry] <= offer_block;
      order_q[offer_block][order_last_q[offer_block]] <= buffer_alloc_entry;
    end
    if (merge_admit_pop_valid) begin
      released_time_q[pop_block] <= admit_merge_head[pop_block].time_stamp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_first_q <= '0;
      order_last_q <= '0;
      released_valid_q <= '0;
      accept_q <= 1'b0;
    end else begin
      if (buffer_accept) begin
        order_last_q[offer_block] <= order_last_q[offer_block] + 1'b1;
      end
      if (merge_admit_pop_valid) begin
        order_first_q[pop_block] <= order_first_q[pop_block] + 1'b1;
      end

      // A sync may move the time base only while the unit is idle
      if (admit_ctrl_idle) begin
        released_valid_q <= '0;
      end else if (merge_admit_pop_valid) begin
        released_valid_q[pop_block] <= 1'b1;
      end
      accept_q <= buffer_accept;
    end
  end

  // Entries held beyond the reservations
  // After a change of the reservations the check waits until the buffer has
  // drained and the two cycles the buffer needs to see them have passed,
  // because entries taken under the old ones may exceed the new pool.
  logic [NUM_BLOCKS-1:0][RESERVED_W-1:0] reserved_q;
  logic reserved_change;
  logic [1:0] reserved_change_q;
  logic reserved_moved_q;
  logic [COUNT_W+BLOCK_INDEX_W:0] beyond_reserved;

  always_comb begin
    reserved_change = 1'b0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (ctrl_admit_share_cfg[block].reserved != reserved_q[block]) begin
        reserved_change = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_change_q <= '1;
      reserved_moved_q  <= 1'b1;
    end else begin
      reserved_change_q <= {reserved_change_q[0], reserved_change};
      if (reserved_change) begin
        reserved_moved_q <= 1'b1;
      end else if (buffer_charged_total == '0 && reserved_change_q == '0) begin
        reserved_moved_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      reserved_q[block] <= ctrl_admit_share_cfg[block].reserved;
    end
  end

  always_comb begin
    beyond_reserved = '0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (32'(buffer_charged[block]) > 32'(ctrl_admit_share_cfg[block].reserved)) begin
        beyond_reserved = beyond_reserved + (COUNT_W + BLOCK_INDEX_W + 1)'(
            32'(buffer_charged[block]) - 32'(ctrl_admit_share_cfg[block].reserved));
      end
    end
  end

  // Entry accounting
  entry_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_total) + 32'(buffer_occupied) == MERGE_DEPTH)
  else $error("free %0d plus occupied %0d is not the depth", free_total, buffer_occupied);

  occupancy_total :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy_sum) == 32'(buffer_occupied))
  else $error("block occupancies add to %0d, occupied %0d", occupancy_sum, buffer_occupied);

  // A charge outlives its entry, from the pop until the merge releases it
  charged_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(charged_sum) == 32'(buffer_charged_total) && buffer_charged_total <= COUNT_W'(MERGE_DEPTH))
  else $error("block charges add to %0d, charged %0d", charged_sum, buffer_charged_total);

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_charge
    charge_covers_entries :
    assert property (@(posedge clk) disable iff (!rst_n)
        buffer_charged[block] >= buffer_occupancy[block])
    else $error("block %0d holds more entries than charges", block);
  end

  release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !merge_admit_pop_valid || held_q[buffer_release_entry])
  else $error("entry %0d released while free", buffer_release_entry);

  allocate_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !buffer_accept || !held_q[buffer_alloc_entry])
  else $error("entry %0d allocated while held", buffer_alloc_entry);

  within_limits :
  assert property (@(posedge clk) disable iff (!rst_n) !buffer_accept || offer_within_limits)
  else $error("block %0d written beyond reservation and cap", offer_block);

  release_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_admit_pop_valid |-> owner_q[buffer_release_entry] == pop_block)
  else $error("entry %0d released by block %0d", buffer_release_entry, pop_block);

  release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_admit_pop_valid |-> buffer_release_entry == order_q[pop_block][order_first_q[pop_block]])
  else $error("block %0d released entry %0d out of turn", pop_block, buffer_release_entry);

  release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_admit_pop_valid && released_valid_q[pop_block] |->
      time_before(
      released_time_q[pop_block], admit_merge_head[pop_block].time_stamp
  ))
  else $error("block %0d released a single at or before its previous one", pop_block);

  shared_within_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reserved_moved_q && 32'(reserved_sum) <= MERGE_DEPTH |->
      32'(beyond_reserved) <= MERGE_DEPTH - 32'(reserved_sum))
  else $error("blocks hold %0d entries beyond their reservations", beyond_reserved);

  // With legal reservations a block below its own is never refused, except
  // while charges taken before a reservation change are still held
  reservation_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(buffer_offer_valid && offer_below_reserved && !buffer_accept) || reserved_moved_q ||
      (32'(reserved_sum) > MERGE_DEPTH))
  else $error("block %0d refused below its reservation", offer_block);

  // Heads
  pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      !merge_admit_pop_valid || admit_merge_head_valid[pop_block])
  else $error("pop of block %0d without a head", pop_block);

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    head_visible :
    assert property (@(posedge clk) disable iff (!rst_n)
        (buffer_occupancy[block] == '0) || admit_merge_head_valid[block])
    else $error("block %0d holds singles without a head", block);

    head_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        (buffer_occupancy[block] != '0) || !admit_merge_head_valid[block])
    else $error("block %0d shows a head while empty", block);

    pending_consistent :
    assert property (@(posedge clk) disable iff (!rst_n)
        admit_merge_pending[block] ==
        ((buffer_occupancy[block] != '0) && !admit_merge_head_valid[block]))
    else $error("block %0d pending flag wrong", block);

    head_before_second :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(admit_merge_head_valid[block] && buffer_second_valid[block]) ||
        time_before(
        admit_merge_head[block].time_stamp, buffer_second[block].time_stamp
    ))
    else $error("block %0d head not before its second", block);
  end

  // Events, one per single after a fixed latency
  one_event_per_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_ctrl_event.valid == single_history_q[LATENCY-1])
  else $error("event without a single or single without an event");

  event_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_ctrl_event.valid |-> (admit_ctrl_event.kind == SINGLE_ACCEPTED) == accept_q)
  else $error("event kind disagrees with the buffer");

  // With legal settings the path from a single's time to the buffer stays
  // within the latency budget, so no single is ever late
  never_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_ctrl_event.valid |-> admit_ctrl_event.kind != SINGLE_LATE)
  else $error("block %0d single late at the buffer", admit_ctrl_event.block);

  // The late rule assumes the horizon steps at most once per cycle in flight
  horizon_step_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_ctrl_idle || (horizon_step == '0) || (horizon_step == kgl_count_t'(1)))
  else $error("horizon jumped with singles in flight");

endmodule
