// Shared singles buffer with per-block queues.
// Every buffered single owns one entry of a 1R1W RAM. Entries are taken from
// a free list and linked into per-block lists, and the first two singles of
// each block are also held in a head and a second register. A new single that
// lands in the first two places is written straight into them, and a pop moves
// the second up to the head while the RAM reads the third into the second.
// The space rules count charges, which a single keeps from its write until
// the merge releases it, so singles waiting inside the merge stay counted.
module kgl_admit_buffer
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS  = 16,
    parameter  int unsigned MERGE_DEPTH = 128,
    localparam int unsigned COUNT_W     = $clog2(MERGE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // Space rules per block
    input logic [NUM_BLOCKS-1:0][RESERVED_W-1:0] ctrl_buffer_reserved,
    input logic [NUM_BLOCKS-1:0][CAP_W-1:0] ctrl_buffer_cap,

    // Offered single, accepted in the same cycle when there is space
    input logic admit_buffer_offer_valid,
    input kgl_single_t admit_buffer_offer,
    output logic buffer_admit_accept,

    // Block heads
    output logic [NUM_BLOCKS-1:0] admit_merge_head_valid,
    output kgl_single_t [NUM_BLOCKS-1:0] admit_merge_head,
    output logic [NUM_BLOCKS-1:0] admit_merge_pending,
    input logic merge_admit_pop_valid,
    input logic [BLOCK_W-1:0] merge_admit_pop_block,

    // Singles released by the merge, one cycle after the release
    input logic merge_admit_release_valid,
    input logic [BLOCK_W-1:0] merge_admit_release_block,

    output logic buffer_admit_empty
);

  localparam int unsigned SINGLE_W = $bits(kgl_single_t);
  localparam int unsigned INDEX_W = $clog2(MERGE_DEPTH);
  localparam int unsigned BLOCK_INDEX_W = $clog2(NUM_BLOCKS);
  localparam int unsigned COMPARE_W = (COUNT_W > CAP_W) ? COUNT_W : CAP_W;
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned GROUPS = (NUM_BLOCKS + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int unsigned RESERVED_SUM_W = RESERVED_W + $clog2(NUM_BLOCKS) + 1;
  localparam logic [COUNT_W-1:0] DEPTH_COUNT = COUNT_W'(MERGE_DEPTH);

  // Per-block charges, held from write to release
  logic [NUM_BLOCKS-1:0][COUNT_W-1:0] charged_q;
  logic [NUM_BLOCKS-1:0][COUNT_W-1:0] shared_held_q;

  // Per-block queue state, from write to pop
  logic [NUM_BLOCKS-1:0][COUNT_W-1:0] occupancy_q;
  logic [NUM_BLOCKS-1:0] head_valid_q;
  kgl_single_t [NUM_BLOCKS-1:0] head_q;
  logic [NUM_BLOCKS-1:0][INDEX_W-1:0] head_entry_q;
  logic [NUM_BLOCKS-1:0] second_valid_q;
  kgl_single_t [NUM_BLOCKS-1:0] second_q;
  logic [NUM_BLOCKS-1:0][INDEX_W-1:0] second_entry_q;
  logic [NUM_BLOCKS-1:0] refill_q;
  logic [NUM_BLOCKS-1:0][INDEX_W-1:0] chain_first_q;
  logic [NUM_BLOCKS-1:0][INDEX_W-1:0] chain_last_q;

  // Links of the block lists and of the free list
  // They are read and written at two places per cycle, so they stay flops,
  // and the array is packed to keep synthesis from inferring a memory.
  logic [MERGE_DEPTH-1:0][INDEX_W-1:0] next_q;

  // Free entries: never used ones counted up from 0, then the free list
  logic [COUNT_W-1:0] fresh_q;
  logic [COUNT_W-1:0] free_count_q;
  logic [INDEX_W-1:0] free_first_q;
  logic [INDEX_W-1:0] free_last_q;
  logic [COUNT_W-1:0] occupied_q;
  logic [COUNT_W-1:0] charged_total_q;
  logic [COUNT_W-1:0] shared_q;

  // Shared pool, MERGE_DEPTH - sum(RESERVED)
  logic [GROUPS-1:0][RESERVED_SUM_W-1:0] reserved_group;
  logic [GROUPS-1:0][RESERVED_SUM_W-1:0] reserved_group_q;
  logic [RESERVED_SUM_W-1:0] reserved_sum;
  logic [COUNT_W-1:0] pool_q;

  // Offer
  logic [BLOCK_INDEX_W-1:0] offer_block;
  logic [NUM_BLOCKS-1:0] below_reserved;
  logic [NUM_BLOCKS-1:0] below_cap;
  logic offer_reserved;
  logic offer_capped;
  logic accept;
  logic fresh_left;
  logic [INDEX_W-1:0] alloc_entry;
  logic take_free;

  // Pop and release
  logic [BLOCK_INDEX_W-1:0] pop_block;
  logic [INDEX_W-1:0] release_entry;
  logic [BLOCK_INDEX_W-1:0] release_block;
  logic release_shared;
  logic [NUM_BLOCKS-1:0] pop_here;
  logic [NUM_BLOCKS-1:0] alloc_here;
  logic [NUM_BLOCKS-1:0] release_here;

  // Chain of the popped and of the offered block
  logic [COUNT_W-1:0] pop_occupancy;
  logic chain_read;
  logic [INDEX_W-1:0] chain_read_entry;
  logic [INDEX_W-1:0] chain_read_next;
  logic [COUNT_W-1:0] offer_occupancy;
  logic [COUNT_W-1:0] offer_occupancy_after;
  logic offer_pop_same;
  logic chain_append;
  logic chain_link;
  logic [INDEX_W-1:0] chain_link_entry;

  logic free_push_link;
  logic [INDEX_W-1:0] free_first_next;

  logic [SINGLE_W-1:0] ram_rd_data;
  logic [INDEX_W-1:0] refill_entry_q;

  logic [BLOCK_W-1:0] pop_block_unused;
  logic [BLOCK_W-1:0] release_block_unused;
  logic [NUM_BLOCKS-1:0] second_valid_unused;

  assign offer_block = BLOCK_INDEX_W'(admit_buffer_offer.block);
  assign pop_block = BLOCK_INDEX_W'(merge_admit_pop_block);
  assign release_block = BLOCK_INDEX_W'(merge_admit_release_block);

  // Space: within the reservation, or under the cap while the pool lasts
  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      below_reserved[block] = COMPARE_W'(charged_q[block]) <
          COMPARE_W'(ctrl_buffer_reserved[block]);
      below_cap[block] = COMPARE_W'(charged_q[block]) < COMPARE_W'(ctrl_buffer_cap[block]);
    end
  end

  assign offer_reserved = below_reserved[offer_block];
  assign offer_capped = below_cap[offer_block] && (shared_q < pool_q);
  assign accept = admit_buffer_offer_valid && (charged_total_q != DEPTH_COUNT) &&
      (offer_reserved || offer_capped);
  assign buffer_admit_accept = accept;

  assign fresh_left = fresh_q != DEPTH_COUNT;
  assign alloc_entry = fresh_left ? fresh_q[INDEX_W-1:0] : free_first_q;
  assign take_free = accept && !fresh_left;

  assign release_entry = head_entry_q[pop_block];
  assign release_shared = merge_admit_release_valid && (shared_held_q[release_block] != '0);

  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      pop_here[block] = merge_admit_pop_valid && (pop_block == BLOCK_INDEX_W'(block));
      alloc_here[block] = accept && (offer_block == BLOCK_INDEX_W'(block));
      release_here[block] = merge_admit_release_valid && (release_block == BLOCK_INDEX_W'(block));
    end
  end

  // The popped block reads its third single into the second register
  assign pop_occupancy = occupancy_q[pop_block];
  assign chain_read = merge_admit_pop_valid && (pop_occupancy >= COUNT_W'(3));
  assign chain_read_entry = chain_first_q[pop_block];
  assign chain_read_next = next_q[chain_read_entry];

  // The offered block appends past its second register
  assign offer_occupancy = occupancy_q[offer_block];
  assign offer_pop_same = merge_admit_pop_valid && (pop_block == offer_block);
  assign offer_occupancy_after = offer_occupancy - COUNT_W'(offer_pop_same);
  assign chain_append = accept && (offer_occupancy_after >= COUNT_W'(2));
  assign chain_link = chain_append &&
      (offer_occupancy - COUNT_W'(offer_pop_same && chain_read) >= COUNT_W'(3));
  assign chain_link_entry = chain_last_q[offer_block];

  // A released entry is linked behind the free list unless that list empties
  assign free_push_link = merge_admit_pop_valid && (free_count_q != COUNT_W'(take_free));
  assign free_first_next = next_q[free_first_q];

  // Singles RAM
  kgl_ram_1r1w #(
      .DEPTH(MERGE_DEPTH),
      .WIDTH(SINGLE_W)
  ) u_singles (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr(alloc_entry),
      .wr_data(admit_buffer_offer),
      .rd_en  (chain_read),
      .rd_addr(chain_read_entry),
      .rd_data(ram_rd_data)
  );

  // Links
  always_ff @(posedge clk) begin
    if (chain_link) begin
      next_q[chain_link_entry] <= alloc_entry;
    end
    if (free_push_link) begin
      next_q[free_last_q] <= release_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (chain_read) begin
      refill_entry_q <= chain_read_entry;
    end
  end

  // Free entries and totals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q         <= '0;
      free_count_q    <= '0;
      free_first_q    <= '0;
      free_last_q     <= '0;
      occupied_q      <= '0;
      charged_total_q <= '0;
      shared_q        <= '0;
    end else begin
      if (accept && fresh_left) begin
        fresh_q <= fresh_q + 1'b1;
      end

      if (merge_admit_pop_valid && !free_push_link) begin
        free_first_q <= release_entry;
      end else if (take_free) begin
        free_first_q <= free_first_next;
      end
      if (merge_admit_pop_valid) begin
        free_last_q <= release_entry;
      end
      free_count_q <= free_count_q - COUNT_W'(take_free) + COUNT_W'(merge_admit_pop_valid);

      occupied_q <= occupied_q + COUNT_W'(accept) - COUNT_W'(merge_admit_pop_valid);
      charged_total_q <= charged_total_q + COUNT_W'(accept) - COUNT_W'(merge_admit_release_valid);
      shared_q <= shared_q + COUNT_W'(accept && !offer_reserved) - COUNT_W'(release_shared);
    end
  end

  // Per-block queues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_q      <= '0;
      shared_held_q  <= '0;
      occupancy_q    <= '0;
      head_valid_q   <= '0;
      second_valid_q <= '0;
      refill_q       <= '0;
      chain_first_q  <= '0;
      chain_last_q   <= '0;
    end else begin
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        charged_q[block] <= charged_q[block] + COUNT_W'(alloc_here[block]) -
            COUNT_W'(release_here[block]);
        shared_held_q[block] <= shared_held_q[block] +
            COUNT_W'(alloc_here[block] && !offer_reserved) -
            COUNT_W'(release_here[block] && (shared_held_q[block] != '0));
        occupancy_q[block] <= occupancy_q[block] + COUNT_W'(alloc_here[block]) -
            COUNT_W'(pop_here[block]);

        // Head
        if (pop_here[block]) begin
          head_valid_q[block] <= (occupancy_q[block] >= COUNT_W'(2)) || alloc_here[block];
        end else if (alloc_here[block]) begin
          head_valid_q[block] <= 1'b1;
        end

        // Second and its refill from the RAM
        if (pop_here[block]) begin
          refill_q[block] <= occupancy_q[block] >= COUNT_W'(3);
          second_valid_q[block] <= (occupancy_q[block] == COUNT_W'(2)) && alloc_here[block];
        end else begin
          refill_q[block] <= 1'b0;
          if (refill_q[block] || (alloc_here[block] && occupancy_q[block] == COUNT_W'(1))) begin
            second_valid_q[block] <= 1'b1;
          end
        end

        // Chain past the second
        if (pop_here[block] && occupancy_q[block] >= COUNT_W'(3)) begin
          if (alloc_here[block] && occupancy_q[block] == COUNT_W'(3)) begin
            chain_first_q[block] <= alloc_entry;
          end else begin
            chain_first_q[block] <= chain_read_next;
          end
        end else if (alloc_here[block] && (occupancy_q[block] - COUNT_W'(pop_here[block]) ==
                                           COUNT_W'(2))) begin
          chain_first_q[block] <= alloc_entry;
        end
        if (alloc_here[block] && (occupancy_q[block] - COUNT_W'(pop_here[block]) >= COUNT_W'(2))) begin
          chain_last_q[block] <= alloc_entry;
        end
      end
    end
  end

  // Head and second data, valid bits above
  always_ff @(posedge clk) begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (pop_here[block] && occupancy_q[block] >= COUNT_W'(2)) begin
        head_q[block] <= refill_q[block] ? kgl_single_t'(ram_rd_data) : second_q[block];
        head_entry_q[block] <= refill_q[block] ? refill_entry_q : second_entry_q[block];
      end else if (alloc_here[block] && occupancy_q[block] == COUNT_W'(pop_here[block])) begin
        head_q[block] <= admit_buffer_offer;
        head_entry_q[block] <= alloc_entry;
      end

      if (alloc_here[block] && occupancy_q[block] - COUNT_W'(pop_here[block]) == COUNT_W'(1)) begin
        second_q[block] <= admit_buffer_offer;
        second_entry_q[block] <= alloc_entry;
      end else if (refill_q[block] && !pop_here[block]) begin
        second_q[block] <= ram_rd_data;
        second_entry_q[block] <= refill_entry_q;
      end
    end
  end

  // Shared pool from the reservations, two stages because they change only at apply
  always_comb begin
    reserved_sum = '0;
    for (int group = 0; group < int'(GROUPS); group++) begin
      reserved_sum = reserved_sum + reserved_group_q[group];
    end
  end

  always_comb begin
    reserved_group = '0;
    for (int group = 0; group < int'(GROUPS); group++) begin
      for (int member = 0; member < int'(GROUP_SIZE); member++) begin
        if (group * GROUP_SIZE + member < int'(NUM_BLOCKS)) begin
          reserved_group[group] = reserved_group[group] +
              RESERVED_SUM_W'(ctrl_buffer_reserved[group*GROUP_SIZE+member]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_group_q <= '0;
      pool_q <= '0;
    end else begin
      reserved_group_q <= reserved_group;
      pool_q <= (reserved_sum >= RESERVED_SUM_W'(MERGE_DEPTH)) ? '0 :
          COUNT_W'(RESERVED_SUM_W'(MERGE_DEPTH) - reserved_sum);
    end
  end

  // Heads to the merge
  assign admit_merge_head_valid = head_valid_q;
  assign admit_merge_head = head_q;

  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      admit_merge_pending[block] = (occupancy_q[block] != '0) && !head_valid_q[block];
    end
  end

  assign buffer_admit_empty = occupied_q == '0;

  // Upper block bits at small builds, and the second valid for the checker
  assign pop_block_unused = merge_admit_pop_block;
  assign release_block_unused = merge_admit_release_block;
  assign second_valid_unused = second_valid_q;

endmodule
