// Four-block kgl_admit_buffer with four entries, under free offers and pops
module kgl_admit_buffer_top
  import kgl_pkg::*;
(
    input logic       clk,
    input logic       offer_valid,
    input logic [1:0] offer_block,
    input logic       pop_request,
    input logic [1:0] pop_choice,
    input logic       release_request,
    input logic [1:0] release_choice
);

  localparam int unsigned NUM_BLOCKS = 4;
  localparam int unsigned MERGE_DEPTH = 4;
  localparam int unsigned INDEX_W = $clog2(MERGE_DEPTH);
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned TAG_W = 5;

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );
  logic [1:0] settle_q;
  logic offer_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != 2'd2) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // The shared pool follows the reservations two cycles late, so offers
  // start two cycles after reset. In kgl_admit a single needs seven stages
  // to reach the buffer anyway.
  assign offer_open = rst_n && (settle_q == 2'd2);

  kgl_block_share_cfg_t [NUM_BLOCKS-1:0] share_cfg;
  logic [3:0] reserved_total;

  kgl_formal_share #(
      .NUM_BLOCKS (NUM_BLOCKS),
      .MERGE_DEPTH(MERGE_DEPTH)
  ) u_share (
      .clk           (clk),
      .share_cfg     (share_cfg),
      .reserved_total(reserved_total)
  );
  logic [NUM_BLOCKS-1:0][RESERVED_W-1:0] reserved;
  logic [NUM_BLOCKS-1:0][CAP_W-1:0] cap;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      reserved[b] = share_cfg[b].reserved;
      cap[b]      = share_cfg[b].cap;
    end
  end

  // Offers tagged in order per block
  logic [NUM_BLOCKS-1:0][TAG_W-1:0] offer_tag_q;
  kgl_single_t offer;
  logic accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_tag_q <= '0;
    end else if (offer_valid && offer_open) begin
      offer_tag_q[offer_block] <= offer_tag_q[offer_block] + 1'b1;
    end
  end

  always_comb begin
    offer            = '0;
    offer.time_stamp = kgl_time_t'(offer_tag_q[offer_block]);
    offer.block      = BLOCK_W'(offer_block);
    offer.crystal    = CRYSTAL_W'(offer_tag_q[offer_block]);
  end

  // Merge model: pops a block that shows a head, and releases any block
  // with a popped single at will
  logic [NUM_BLOCKS-1:0] head_valid;
  kgl_single_t [NUM_BLOCKS-1:0] head;
  logic [NUM_BLOCKS-1:0] pending;
  logic pop_valid;
  logic release_valid;
  logic [NUM_BLOCKS-1:0][COUNT_W-1:0] in_merge_q;
  logic empty;

  assign pop_valid = rst_n && pop_request && head_valid[pop_choice];
  assign release_valid = rst_n && release_request && (in_merge_q[release_choice] != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_merge_q <= '0;
    end else begin
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        in_merge_q[b] <= in_merge_q[b] + COUNT_W'(pop_valid && (pop_choice == 2'(b))) -
            COUNT_W'(release_valid && (release_choice == 2'(b)));
      end
    end
  end

  kgl_admit_buffer #(
      .NUM_BLOCKS (NUM_BLOCKS),
      .MERGE_DEPTH(MERGE_DEPTH)
  ) u_buffer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_buffer_reserved     (reserved),
      .ctrl_buffer_cap          (cap),
      .admit_buffer_offer_valid (offer_valid && offer_open),
      .admit_buffer_offer       (offer),
      .buffer_admit_accept      (accept),
      .admit_merge_head_valid   (head_valid),
      .admit_merge_head         (head),
      .admit_merge_pending      (pending),
      .merge_admit_pop_valid    (pop_valid),
      .merge_admit_pop_block    (BLOCK_W'(pop_choice)),
      .merge_admit_release_valid(release_valid),
      .merge_admit_release_block(BLOCK_W'(release_choice)),
      .buffer_admit_empty       (empty)
  );

  logic [INDEX_W-1:0] alloc_entry;
  logic [INDEX_W-1:0] release_entry;
  logic [NUM_BLOCKS-1:0][COUNT_W-1:0] occupancy;
  logic [COUNT_W-1:0] occupied;
  logic [NUM_BLOCKS-1:0][COUNT_W-1:0] charged;

  assign alloc_entry   = u_buffer.alloc_entry;
  assign release_entry = u_buffer.release_entry;
  assign occupancy     = u_buffer.occupancy_q;
  assign occupied      = u_buffer.occupied_q;
  assign charged       = u_buffer.charged_q;

  // Owner of each entry
  logic [MERGE_DEPTH-1:0] held_q;
  logic [MERGE_DEPTH-1:0][1:0] owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (pop_valid) begin
        held_q[release_entry] <= 1'b0;
      end
      if (accept) begin
        held_q[alloc_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      owner_q[alloc_entry] <= offer_block;
    end
  end

  // Reference queue of tags per block
  logic [NUM_BLOCKS-1:0][MERGE_DEPTH-1:0][TAG_W-1:0] expected_q;
  logic [NUM_BLOCKS-1:0][COUNT_W-1:0] expected_count_q;

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_reference
    logic popped;
    logic pushed;
    logic [COUNT_W-1:0] count_after_pop;

    assign popped = pop_valid && (pop_choice == 2'(b));
    assign pushed = accept && (offer_block == 2'(b));
    assign count_after_pop = expected_count_q[b] - COUNT_W'(popped);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_count_q[b] <= '0;
      end else begin
        expected_count_q[b] <= count_after_pop + COUNT_W'(pushed);
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < int'(MERGE_DEPTH); i++) begin
        if (popped) begin
          expected_q[b][i] <= (i + 1 < int'(MERGE_DEPTH)) ? expected_q[b][(i+1)%MERGE_DEPTH] : '0;
        end
        if (pushed && (int'(count_after_pop) == i)) begin
          expected_q[b][i] <= offer_tag_q[b];
        end
      end
    end
  end

  // Observers
  logic [NUM_BLOCKS-1:0] head_match;
  logic [COUNT_W+2:0] beyond_reserved;
  logic offer_reserved;

  always_comb begin
    beyond_reserved = '0;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      head_match[b] = (head_valid[b] == (expected_count_q[b] != '0)) &&
          (!head_valid[b] || (head[b].crystal[TAG_W-1:0] == expected_q[b][0]) &&
          (head[b].block == BLOCK_W'(b)));
      if (int'(charged[b]) > int'(share_cfg[b].reserved)) begin
        beyond_reserved = beyond_reserved + (COUNT_W + 3)'(charged[b]) -
            (COUNT_W + 3)'(share_cfg[b].reserved);
      end
    end
  end

  assign offer_reserved = int'(charged[offer_block]) < int'(share_cfg[offer_block].reserved);

  // No entry is taken while held, and only its owner releases it
  a_alloc_free :
  assert property (@(posedge clk) !rst_n || !accept || !held_q[alloc_entry]);

  a_release_owned :
  assert property (@(posedge clk) !rst_n || !pop_valid ||
      (held_q[release_entry] && (owner_q[release_entry] == pop_choice)));

  a_entries_counted :
  assert property (@(posedge clk) !rst_n || (occupancy == expected_count_q) &&
      ((COUNT_W + 1)'(MERGE_DEPTH) - (COUNT_W + 1)'(u_buffer.fresh_q) +
      (COUNT_W + 1)'(u_buffer.free_count_q) + (COUNT_W + 1)'(occupied) ==
      (COUNT_W + 1)'(MERGE_DEPTH)));

  // Every single keeps its charge from its write until its release
  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_charge
    a_charge_held :
    assert property (@(posedge clk) !rst_n || (charged[b] == expected_count_q[b] + in_merge_q[b]));
  end

  // Reserved entries stay free for their own block
  a_shared_within_pool :
  assert property (@(posedge clk) !rst_n ||
      (beyond_reserved <= (COUNT_W + 3)'(MERGE_DEPTH) - (COUNT_W + 3)'(reserved_total)));

  a_reserved_accepted :
  assert property (@(posedge clk) !offer_open || !offer_valid || !offer_reserved || accept);

  // Each block's singles leave in order and once each, and a block that
  // holds singles always shows its oldest one
  a_heads_in_order :
  assert property (@(posedge clk) !rst_n || (head_match == '1));

  logic unused_outputs;
  assign unused_outputs = ^{pending, empty};

endmodule
