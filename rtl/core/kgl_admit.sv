// Admission and shared singles buffer.
// Each single first refills its block's token bucket from the time since the
// block's previous single and takes a token if it can. A single with a token
// is then checked against the merge horizon and offered to the shared buffer,
// which accepts it into the block's queue when the space rules allow. Every
// single ends in exactly one event, accepted or one kind of drop.
module kgl_admit
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS  = 16,
    parameter int unsigned MERGE_DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    // Time base and horizon
    input kgl_count_t ctrl_admit_horizon,

    // Per-block sharing configuration and clears at apply
    input kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_admit_share_cfg,
    input logic [NUM_BLOCKS-1:0] ctrl_admit_block_clear,

    // Singles from the block builder
    input logic build_admit_single_valid,
    input kgl_single_t build_admit_single,

    // Block heads for the merge; a pop shows the next head in the following cycle
    output logic [NUM_BLOCKS-1:0] admit_merge_head_valid,
    output kgl_single_t [NUM_BLOCKS-1:0] admit_merge_head,
    output logic [NUM_BLOCKS-1:0] admit_merge_pending,
    input logic merge_admit_pop_valid,
    input logic [BLOCK_W-1:0] merge_admit_pop_block,

    // Released singles return their buffer charge
    input logic merge_admit_release_valid,
    input logic [BLOCK_W-1:0] merge_admit_release_block,

    // Events and status
    output kgl_single_event_t admit_ctrl_event,
    output logic admit_ctrl_idle
);

  localparam int unsigned BLOCK_INDEX_W = $clog2(NUM_BLOCKS);
  localparam int unsigned UNIT_W = 16;
  localparam int unsigned ELAPSED_W = 20;
  localparam int unsigned ELAPSED_HIGH_W = ELAPSED_W - UNIT_W;
  localparam int unsigned LEVEL_W = TOKEN_DEPTH_W + UNIT_W;
  localparam int unsigned ADDEND_W = LEVEL_W + 2;
  localparam int unsigned LOW_PRODUCT_W = TOKEN_RATE_W + UNIT_W;
  localparam int unsigned HIGH_PRODUCT_W = TOKEN_RATE_W + ELAPSED_HIGH_W;
  localparam int unsigned REFILL_W = TOKEN_RATE_W + ELAPSED_W;
  localparam int unsigned LAST_STAGE = 7;
  localparam logic [ADDEND_W-1:0] ONE_TOKEN = ADDEND_W'(1) << UNIT_W;
  localparam logic [ADDEND_W-1:0] REFILL_LIMIT = ADDEND_W'(1) << LEVEL_W;

  // Single and its block settings along the pipeline
  typedef struct packed {
    kgl_single_t single;
    logic [TOKEN_RATE_W-1:0] rate;
    logic [TOKEN_DEPTH_W-1:0] depth;
  } context_t;

  logic [LAST_STAGE:1] valid_q;
  context_t [LAST_STAGE:1] context_q;
  logic [BLOCK_INDEX_W-1:0] input_block;

  // Previous single of each block
  logic [NUM_BLOCKS-1:0] previous_valid_q;
  kgl_count_t [NUM_BLOCKS-1:0] previous_count_q;

  kgl_count_t previous_s1;
  logic first_s1;
  kgl_count_t difference_s2;
  logic first_s2;
  logic [ELAPSED_W-1:0] elapsed_s3;
  logic [LOW_PRODUCT_W-1:0] refill_low_s4;
  logic [HIGH_PRODUCT_W-1:0] refill_high_s4;
  logic [REFILL_W-1:0] refill_s5;

  // Token bucket
  logic [NUM_BLOCKS-1:0] bucket_full_q;
  logic [NUM_BLOCKS-1:0][LEVEL_W-1:0] level_q;
  logic [ADDEND_W-1:0] refill_limited;
  logic [ADDEND_W-1:0] cap_s5;
  logic [BLOCK_INDEX_W-1:0] block_s5;
  logic [BLOCK_INDEX_W-1:0] block_s6;
  logic [LEVEL_W-1:0] level_s6;
  logic [LEVEL_W-1:0] add_plain_s6;
  logic signed [ADDEND_W-1:0] add_token_s6;
  logic signed [ADDEND_W-1:0] add_cap_s6;
  logic [LEVEL_W-1:0] level_after_full_s6;
  logic unlimited_s6;
  logic [LEVEL_W-1:0] level_plain;
  logic signed [ADDEND_W-1:0] level_token;
  logic signed [ADDEND_W-1:0] level_cap;
  logic bucket_admit;
  logic [LEVEL_W-1:0] level_next;
  logic admit_s7;

  // Late rule
  kgl_count_t horizon_difference;
  logic before_horizon_s7;
  logic at_horizon_s7;
  kgl_count_t horizon_s7;
  logic late;

  // Buffer
  logic offer_valid;
  logic buffer_admit_accept;
  logic buffer_admit_empty;
  logic [NUM_BLOCKS-1:0][RESERVED_W-1:0] share_reserved;
  logic [NUM_BLOCKS-1:0][CAP_W-1:0] share_cap;
  logic event_valid_q;
  logic [BLOCK_W-1:0] event_block_q;
  kgl_single_event_e event_kind_q;

  assign input_block = BLOCK_INDEX_W'(build_admit_single.block);

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST_STAGE-1:1], build_admit_single_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (build_admit_single_valid) begin
      context_q[1].single <= build_admit_single;
      context_q[1].rate   <= ctrl_admit_share_cfg[input_block].token_rate;
      context_q[1].depth  <= ctrl_admit_share_cfg[input_block].token_depth;
    end
    for (int stage = 2; stage <= int'(LAST_STAGE); stage++) begin
      if (valid_q[stage-1]) begin
        context_q[stage] <= context_q[stage-1];
      end
    end
  end

  // s1 previous single of the block, the first after a clear has no elapsed time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q <= '0;
    end else begin
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        if (build_admit_single_valid && input_block == BLOCK_INDEX_W'(block)) begin
          previous_valid_q[block] <= 1'b1;
        end else if (ctrl_admit_block_clear[block]) begin
          previous_valid_q[block] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (build_admit_single_valid && input_block == BLOCK_INDEX_W'(block)) begin
        previous_count_q[block] <= build_admit_single.time_stamp[TIME_W-1:FRACTION_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (build_admit_single_valid) begin
      previous_s1 <= previous_count_q[input_block];
      first_s1 <= !previous_valid_q[input_block] || ctrl_admit_block_clear[input_block];
    end
  end

  // s2 elapsed sample count
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      difference_s2 <= context_q[1].single.time_stamp[TIME_W-1:FRACTION_W] - previous_s1;
      first_s2 <= first_s1;
    end
  end

  // s3 saturation at 2^20 - 1
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      if (first_s2) begin
        elapsed_s3 <= '0;
      end else if (|difference_s2[SAMPLE_COUNT_W-1:ELAPSED_W]) begin
        elapsed_s3 <= '1;
      end else begin
        elapsed_s3 <= difference_s2[ELAPSED_W-1:0];
      end
    end
  end

  // s4 refill products, split at bit 16 to stay 16 x 16
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      refill_low_s4 <= LOW_PRODUCT_W'(context_q[3].rate) * LOW_PRODUCT_W'(elapsed_s3[UNIT_W-1:0]);
      refill_high_s4 <= HIGH_PRODUCT_W'(context_q[3].rate) *
          HIGH_PRODUCT_W'(elapsed_s3[ELAPSED_W-1:UNIT_W]);
    end
  end

  // s5 refill R * elapsed
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      refill_s5 <= REFILL_W'(refill_low_s4) + (REFILL_W'(refill_high_s4) << UNIT_W);
    end
  end

  assign block_s5 = BLOCK_INDEX_W'(context_q[5].single.block);

  // s6 bucket operands. The refill is limited to 2^24, which already fills
  // any bucket. The level comes from the single one stage ahead when it has
  // the same block, because that single writes the level only now.
  assign refill_limited = (|refill_s5[REFILL_W-1:LEVEL_W]) ? REFILL_LIMIT :
      ADDEND_W'(refill_s5[LEVEL_W-1:0]);
  assign cap_s5 = ADDEND_W'(context_q[5].depth) << UNIT_W;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      block_s6 <= block_s5;
      add_plain_s6 <= LEVEL_W'(refill_limited);
      add_token_s6 <= refill_limited - ONE_TOKEN;
      add_cap_s6 <= refill_limited - cap_s5;
      level_after_full_s6 <= LEVEL_W'(cap_s5 - ONE_TOKEN);
      unlimited_s6 <= context_q[5].depth == '0;
      if (valid_q[6] && block_s6 == block_s5) begin
        level_s6 <= level_next;
      end else if (bucket_full_q[block_s5]) begin
        level_s6 <= LEVEL_W'(cap_s5);
      end else begin
        level_s6 <= level_q[block_s5];
      end
    end
  end

  // s7 bucket update: the capped level, then one token if there is one
  assign level_plain = level_s6 + add_plain_s6;
  assign level_token = ADDEND_W'(level_s6) + add_token_s6;
  assign level_cap   = ADDEND_W'(level_s6) + add_cap_s6;

  always_comb begin
    if (unlimited_s6) begin
      bucket_admit = 1'b1;
      level_next   = level_s6;
    end else if (!level_cap[ADDEND_W-1]) begin
      bucket_admit = 1'b1;
      level_next   = level_after_full_s6;
    end else if (!level_token[ADDEND_W-1]) begin
      bucket_admit = 1'b1;
      level_next   = level_token[LEVEL_W-1:0];
    end else begin
      bucket_admit = 1'b0;
      level_next   = level_plain;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_full_q <= '1;
    end else begin
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        if (ctrl_admit_block_clear[block]) begin
          bucket_full_q[block] <= 1'b1;
        end else if (valid_q[6] && block_s6 == BLOCK_INDEX_W'(block)) begin
          bucket_full_q[block] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (valid_q[6] && block_s6 == BLOCK_INDEX_W'(block)) begin
        level_q[block] <= level_next;
      end
    end
  end

  // s7 horizon compares; the horizon steps at most once before the offer
  assign horizon_difference = context_q[6].single.time_stamp[TIME_W-1:FRACTION_W] -
      ctrl_admit_horizon;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      admit_s7 <= bucket_admit;
      before_horizon_s7 <= horizon_difference[SAMPLE_COUNT_W-1];
      at_horizon_s7 <= horizon_difference == '0;
      horizon_s7 <= ctrl_admit_horizon;
    end
  end

  // Offer, late against the horizon of this cycle
  assign late = before_horizon_s7 || (at_horizon_s7 && (ctrl_admit_horizon != horizon_s7));
  assign offer_valid = valid_q[LAST_STAGE] && admit_s7 && !late;

  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      share_reserved[block] = ctrl_admit_share_cfg[block].reserved;
      share_cap[block] = ctrl_admit_share_cfg[block].cap;
    end
  end

  kgl_admit_buffer #(
      .NUM_BLOCKS (NUM_BLOCKS),
      .MERGE_DEPTH(MERGE_DEPTH)
  ) u_buffer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_buffer_reserved     (share_reserved),
      .ctrl_buffer_cap          (share_cap),
      .admit_buffer_offer_valid (offer_valid),
      .admit_buffer_offer       (context_q[LAST_STAGE].single),
      .buffer_admit_accept      (buffer_admit_accept),
      .admit_merge_head_valid   (admit_merge_head_valid),
      .admit_merge_head         (admit_merge_head),
      .admit_merge_pending      (admit_merge_pending),
      .merge_admit_pop_valid    (merge_admit_pop_valid),
      .merge_admit_pop_block    (merge_admit_pop_block),
      .merge_admit_release_valid(merge_admit_release_valid),
      .merge_admit_release_block(merge_admit_release_block),
      .buffer_admit_empty       (buffer_admit_empty)
  );

  // One event per single
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
    end else begin
      event_valid_q <= valid_q[LAST_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[LAST_STAGE]) begin
      event_block_q <= context_q[LAST_STAGE].single.block;
      if (!admit_s7) begin
        event_kind_q <= SINGLE_ADMISSION_DROP;
      end else if (late) begin
        event_kind_q <= SINGLE_LATE;
      end else if (!buffer_admit_accept) begin
        event_kind_q <= SINGLE_BUFFER_FULL;
      end else begin
        event_kind_q <= SINGLE_ACCEPTED;
      end
    end
  end

  assign admit_ctrl_event.valid = event_valid_q;
  assign admit_ctrl_event.block = event_block_q;
  assign admit_ctrl_event.kind = event_kind_q;
  assign admit_ctrl_idle = !(|valid_q) && buffer_admit_empty;

endmodule
