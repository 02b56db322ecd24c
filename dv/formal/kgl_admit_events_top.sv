// Four-block kgl_admit at the smallest merge depth, under free singles and pops
module kgl_admit_events_top
  import kgl_pkg::*;
(
    input logic       clk,
    input logic       single_valid,
    input logic [1:0] single_block,
    input logic [2:0] single_offset,
    input logic [3:0] block_clear,
    input logic       pop_request,
    input logic [1:0] pop_choice
);

  localparam int unsigned NUM_BLOCKS = 4;
  localparam int unsigned MERGE_DEPTH = 64;
  localparam int unsigned TAG_W = 5;
  localparam int unsigned LATENCY = 8;

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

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

  // Horizon and singles with a tag per block
  // The horizon steps every cycle, which keeps every time constant per step
  // and the problem small. A single lies 4 to 11 samples past the horizon, so
  // it reaches the buffer on either side of it after the seven stages.
  kgl_count_t horizon_q;
  logic [NUM_BLOCKS-1:0][TAG_W-1:0] input_tag_q;
  kgl_single_t single;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_q   <= '0;
      input_tag_q <= '0;
    end else begin
      horizon_q <= horizon_q + 1'b1;
      if (single_valid) begin
        input_tag_q[single_block] <= input_tag_q[single_block] + 1'b1;
      end
    end
  end

  always_comb begin
    single            = '0;
    single.time_stamp = {horizon_q + kgl_count_t'(single_offset) + kgl_count_t'(4), 6'd0};
    single.block      = BLOCK_W'(single_block);
    single.crystal    = CRYSTAL_W'(input_tag_q[single_block]);
  end

  // Merge model: pops a block that shows a head and releases the single a
  // cycle later
  logic [NUM_BLOCKS-1:0] head_valid;
  kgl_single_t [NUM_BLOCKS-1:0] head;
  logic [NUM_BLOCKS-1:0] pending;
  logic pop_valid;
  logic release_valid_q;
  logic [1:0] release_block_q;
  kgl_single_event_t single_event;
  logic idle;

  assign pop_valid = rst_n && pop_request && head_valid[pop_choice];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
      release_block_q <= '0;
    end else begin
      release_valid_q <= pop_valid;
      release_block_q <= pop_choice;
    end
  end

  kgl_admit #(
      .NUM_BLOCKS (NUM_BLOCKS),
      .MERGE_DEPTH(MERGE_DEPTH)
  ) u_admit (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_admit_horizon       (horizon_q),
      .ctrl_admit_share_cfg     (share_cfg),
      .ctrl_admit_block_clear   (block_clear),
      .build_admit_single_valid (single_valid && rst_n),
      .build_admit_single       (single),
      .admit_merge_head_valid   (head_valid),
      .admit_merge_head         (head),
      .admit_merge_pending      (pending),
      .merge_admit_pop_valid    (pop_valid),
      .merge_admit_pop_block    (BLOCK_W'(pop_choice)),
      .merge_admit_release_valid(release_valid_q),
      .merge_admit_release_block(BLOCK_W'(release_block_q)),
      .admit_ctrl_event         (single_event),
      .admit_ctrl_idle          (idle)
  );

  // Buffer internals
  logic accept;
  logic offer_valid;
  logic [1:0] offer_block;

  assign accept      = u_admit.u_buffer.accept;
  assign offer_valid = u_admit.u_buffer.admit_buffer_offer_valid;
  assign offer_block = u_admit.u_buffer.admit_buffer_offer.block[1:0];

  // Observers
  logic [LATENCY-1:0] single_history_q;
  logic accept_q;
  logic [TAG_W-1:0] offer_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_history_q <= '0;
      accept_q <= 1'b0;
    end else begin
      single_history_q <= {single_history_q[LATENCY-2:0], single_valid && rst_n};
      accept_q <= accept;
    end
  end

  // Block and tag of the singles in flight, seven stages behind the input
  logic [LATENCY-2:0][TAG_W+1:0] tag_history_q;

  always_ff @(posedge clk) begin
    tag_history_q <= {tag_history_q[LATENCY-3:0], single_block, input_tag_q[single_block]};
  end

  assign offer_tag = u_admit.u_buffer.admit_buffer_offer.crystal[TAG_W-1:0];

  // Offers carry the singles in the order they came
  a_offer_in_order :
  assert property (@(posedge clk) !rst_n || !offer_valid ||
      ({offer_block, offer_tag} == tag_history_q[LATENCY-2]));

  // One event per single, accepted exactly when the buffer took it
  a_one_event :
  assert property (@(posedge clk) !rst_n || (single_event.valid == single_history_q[LATENCY-1]));

  a_event_accepted :
  assert property (@(posedge clk) !rst_n || !single_event.valid ||
      ((single_event.kind == SINGLE_ACCEPTED) == accept_q));

  logic unused_outputs;
  assign unused_outputs = ^{head_valid, head, pending, idle};

endmodule
