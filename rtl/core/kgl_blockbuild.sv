// Block builder.
// Hits from all lanes park in per-block skid buffers and a round-robin
// arbiter takes one per cycle into a fixed-latency pipeline that computes the
// energy sum and Anger position, looks up the crystal and its calibration and
// applies energy gain and time offsets. Every hit leaves the pipeline exactly
// once, as a single or as a drop event, so the output never stalls and per-block
// order is kept.
module kgl_blockbuild
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    // Hits from the lanes
    input logic [NUM_BLOCKS-1:0] lane_build_hit_valid,
    input kgl_hit_t [NUM_BLOCKS-1:0] lane_build_hit,

    // Configuration
    input logic [NUM_BLOCKS-1:0] ctrl_build_bypass,
    input logic [NUM_BLOCKS-1:0][COARSE_OFFSET_W-1:0] ctrl_build_coarse_offset,
    input logic [ENERGY_SHIFT_W-1:0] ctrl_build_energy_shift,

    // Position and calibration table port
    input logic ctrl_build_table_valid,
    input kgl_table_req_t ctrl_build_table_req,
    output logic build_ctrl_table_done,
    output logic [31:0] build_ctrl_table_data,

    // Singles to admission, one per cycle, never stalled
    output logic build_admit_single_valid,
    output kgl_single_t build_admit_single,

    // Drops and status
    output kgl_single_event_t build_ctrl_event,
    output logic [NUM_BLOCKS-1:0] build_ctrl_block_empty,
    output logic build_ctrl_idle
);

  localparam int unsigned HIT_W = $bits(kgl_hit_t);
  localparam int unsigned GRANT_W = $clog2(NUM_BLOCKS);
  localparam int unsigned MAGNITUDE_W = ENERGY_SUM_W - 1;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = MAGNITUDE_W - LOW_W;
  localparam int unsigned LOW_PRODUCT_W = LOW_W + GAIN_W;
  localparam int unsigned HIGH_PRODUCT_W = HIGH_W + GAIN_W;
  localparam int unsigned ROUNDED_W = LOW_PRODUCT_W + 1;
  // One bit above the product for the rounding carry at full scale
  localparam int unsigned TOTAL_W = MAGNITUDE_W + GAIN_W + 1;
  localparam int unsigned TOTAL_HIGH_W = TOTAL_W - LOW_W;
  localparam int unsigned ENERGY_BASE_SHIFT = 14;
  localparam int unsigned LAST_STAGE = 21;
  localparam int unsigned LOOKUP_STAGE = 13;
  localparam int unsigned CALIBRATION_STAGE = 17;
  localparam int unsigned INFLIGHT_W = $clog2(LAST_STAGE + 4);

  // Hit context carried along the pipeline
  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    kgl_time_t time_stamp;
    kgl_flags_t flags;
    logic bypass;
  } context_t;

  // Intake
  logic [NUM_BLOCKS-1:0] intake_skid_ready;
  logic [NUM_BLOCKS-1:0] skid_arb_valid;
  logic [NUM_BLOCKS-1:0][HIT_W-1:0] skid_arb_hit;
  logic [NUM_BLOCKS-1:0] arb_skid_grant;
  logic [GRANT_W-1:0] arb_grant_index;
  logic arb_grant_valid;
  kgl_hit_t arb_hit;

  // Pipeline
  logic [LAST_STAGE:1] valid_q;
  kgl_hit_t hit_s1;
  logic [BLOCK_W-1:0] block_s1;
  logic bypass_s1;
  logic [COARSE_OFFSET_W-1:0] coarse_s1;
  kgl_time_t coarse_time_s1;
  context_t [LAST_STAGE:2] context_q;

  logic anger_build_valid_s13;
  logic anger_build_invalid_s13;
  logic [MAGNITUDE_W-1:0] anger_build_sum_s13;
  logic [POSITION_W-1:0] anger_build_x_s13;
  logic [POSITION_W-1:0] anger_build_y_s13;

  logic [CRYSTAL_W-1:0] tables_build_crystal_s17;
  logic [GAIN_W-1:0] tables_build_gain_s17;
  logic signed [FINE_OFFSET_W-1:0] tables_build_fine_s17;
  logic tables_build_enable_s17;

  logic [LAST_STAGE:14] invalid_q;
  logic [CALIBRATION_STAGE:14][MAGNITUDE_W-1:0] sum_q;
  logic [LAST_STAGE:14][POSITION_W-1:0] x_q;
  logic [LAST_STAGE:14][POSITION_W-1:0] y_q;

  logic [LAST_STAGE:18] disabled_q;
  logic [LAST_STAGE:18][CRYSTAL_W-1:0] crystal_q;
  logic [LOW_PRODUCT_W-1:0] product_low_s18;
  logic [HIGH_PRODUCT_W-1:0] product_high_s18;
  logic [ROUNDED_W-1:0] rounded_low_s19;
  logic [HIGH_PRODUCT_W-1:0] product_high_s19;
  logic [TOTAL_HIGH_W-1:0] total_high_s20;
  logic [LOW_W-1:0] total_low_s20;
  logic [TOTAL_W-1:0] total_s20;
  logic [TOTAL_W-1:0] scaled_s20;
  logic [ENERGY_W-1:0] energy_s21;

  // Status
  logic [NUM_BLOCKS-1:0][INFLIGHT_W-1:0] inflight_q;
  logic [NUM_BLOCKS-1:0] leave_block;

  logic [HIT_W-1:0] hit_unused;
  logic [NUM_BLOCKS-1:0] skid_ready_unused;

  // Intake skid buffers and arbiter
  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_intake
    kgl_skid #(
        .WIDTH(HIT_W)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (lane_build_hit_valid[block]),
        .in_ready (intake_skid_ready[block]),
        .in_data  (lane_build_hit[block]),
        .out_valid(skid_arb_valid[block]),
        .out_ready(arb_skid_grant[block]),
        .out_data (skid_arb_hit[block])
    );
  end

  kgl_rr_arb #(
      .N(NUM_BLOCKS)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (skid_arb_valid),
      .grant       (arb_skid_grant),
      .grant_index (arb_grant_index),
      .grant_valid (arb_grant_valid),
      .grant_accept(1'b1)
  );

  always_comb begin
    arb_hit = '0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      arb_hit = arb_hit | (arb_skid_grant[block] ? kgl_hit_t'(skid_arb_hit[block]) : '0);
    end
  end

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST_STAGE-1:1], arb_grant_valid};
    end
  end

  // s1 granted hit and its block settings
  always_ff @(posedge clk) begin
    if (arb_grant_valid) begin
      hit_s1    <= arb_hit;
      block_s1  <= BLOCK_W'(arb_grant_index);
      bypass_s1 <= ctrl_build_bypass[arb_grant_index];
      coarse_s1 <= ctrl_build_coarse_offset[arb_grant_index];
    end
  end

  // s2 coarse offset
  assign coarse_time_s1 = {{(TIME_W - COARSE_OFFSET_W) {coarse_s1[COARSE_OFFSET_W-1]}}, coarse_s1};

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      context_q[2].block <= block_s1;
      context_q[2].time_stamp <= hit_s1.time_stamp + coarse_time_s1;
      context_q[2].flags <= hit_s1.flags;
      context_q[2].bypass <= bypass_s1;
    end
  end

  // Context delay line, the fine offset is added on the way into s18
  always_ff @(posedge clk) begin
    for (int stage = 3; stage <= int'(LAST_STAGE); stage++) begin
      if (valid_q[stage-1]) begin
        context_q[stage] <= context_q[stage-1];
        if (stage == int'(CALIBRATION_STAGE) + 1) begin
          context_q[stage].time_stamp <= context_q[stage-1].time_stamp + {
            {(TIME_W - FINE_OFFSET_W) {tables_build_fine_s17[FINE_OFFSET_W-1]}},
            tables_build_fine_s17
          };
        end
      end
    end
  end

  // s2 to s13 energy sum and position
  kgl_build_anger u_anger (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .intake_anger_valid_s1  (valid_q[1]),
      .intake_anger_energy_s1 (hit_s1.energy),
      .anger_build_valid_s13  (anger_build_valid_s13),
      .anger_build_invalid_s13(anger_build_invalid_s13),
      .anger_build_sum_s13    (anger_build_sum_s13),
      .anger_build_x_s13      (anger_build_x_s13),
      .anger_build_y_s13      (anger_build_y_s13)
  );

  // s14 to s17 crystal and calibration
  kgl_build_tables #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_tables (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .anger_tables_valid_s13  (anger_build_valid_s13),
      .anger_tables_read_s13   (!context_q[LOOKUP_STAGE].bypass && !anger_build_invalid_s13),
      .anger_tables_block_s13  (context_q[LOOKUP_STAGE].block),
      .anger_tables_x_s13      (anger_build_x_s13),
      .anger_tables_y_s13      (anger_build_y_s13),
      .anger_tables_valid_s12  (valid_q[LOOKUP_STAGE-1]),
      .anger_tables_bypass_s12 (context_q[LOOKUP_STAGE-1].bypass),
      .anger_tables_block_s12  (context_q[LOOKUP_STAGE-1].block),
      .tables_build_crystal_s17(tables_build_crystal_s17),
      .tables_build_gain_s17   (tables_build_gain_s17),
      .tables_build_fine_s17   (tables_build_fine_s17),
      .tables_build_enable_s17 (tables_build_enable_s17),
      .ctrl_build_table_valid  (ctrl_build_table_valid),
      .ctrl_build_table_req    (ctrl_build_table_req),
      .build_ctrl_table_done   (build_ctrl_table_done),
      .build_ctrl_table_data   (build_ctrl_table_data)
  );

  // Anger results alongside the table lookup
  always_ff @(posedge clk) begin
    if (valid_q[LOOKUP_STAGE]) begin
      invalid_q[14] <= anger_build_invalid_s13;
      sum_q[14] <= anger_build_sum_s13;
      x_q[14] <= anger_build_x_s13;
      y_q[14] <= anger_build_y_s13;
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = 15; stage <= int'(LAST_STAGE); stage++) begin
      if (valid_q[stage-1]) begin
        invalid_q[stage] <= invalid_q[stage-1];
        x_q[stage] <= x_q[stage-1];
        y_q[stage] <= y_q[stage-1];
      end
    end
    for (int stage = 15; stage <= int'(CALIBRATION_STAGE); stage++) begin
      if (valid_q[stage-1]) begin
        sum_q[stage] <= sum_q[stage-1];
      end
    end
  end

  // s18 gain products, split at bit 16 to stay 16 x 16
  always_ff @(posedge clk) begin
    if (valid_q[CALIBRATION_STAGE]) begin
      disabled_q[18] <= !tables_build_enable_s17;
      crystal_q[18] <= tables_build_crystal_s17;
      product_low_s18 <= LOW_PRODUCT_W'(sum_q[CALIBRATION_STAGE][LOW_W-1:0]) *
          LOW_PRODUCT_W'(tables_build_gain_s17);
      product_high_s18 <= HIGH_PRODUCT_W'(sum_q[CALIBRATION_STAGE][MAGNITUDE_W-1:LOW_W]) *
          HIGH_PRODUCT_W'(tables_build_gain_s17);
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = 19; stage <= int'(LAST_STAGE); stage++) begin
      if (valid_q[stage-1]) begin
        disabled_q[stage] <= disabled_q[stage-1];
        crystal_q[stage]  <= crystal_q[stage-1];
      end
    end
  end

  // s19 rounding, 2^(13 + ES)
  always_ff @(posedge clk) begin
    if (valid_q[18]) begin
      rounded_low_s19 <= ROUNDED_W'(product_low_s18) +
          (ROUNDED_W'(1) << (ENERGY_BASE_SHIFT - 1 + 32'(ctrl_build_energy_shift)));
      product_high_s19 <= product_high_s18;
    end
  end

  // s20 full product
  always_ff @(posedge clk) begin
    if (valid_q[19]) begin
      total_high_s20 <= TOTAL_HIGH_W'(product_high_s19) +
          TOTAL_HIGH_W'(rounded_low_s19[ROUNDED_W-1:LOW_W]);
      total_low_s20 <= rounded_low_s19[LOW_W-1:0];
    end
  end

  // s21 energy shift and saturation
  assign total_s20  = {total_high_s20, total_low_s20};
  assign scaled_s20 = total_s20 >> (ENERGY_BASE_SHIFT + 32'(ctrl_build_energy_shift));

  always_ff @(posedge clk) begin
    if (valid_q[20]) begin
      energy_s21 <= (|scaled_s20[TOTAL_W-1:ENERGY_W]) ? '1 : scaled_s20[ENERGY_W-1:0];
    end
  end

  // Output, a single or one drop event per hit
  always_comb begin
    build_admit_single_valid = valid_q[LAST_STAGE] && !invalid_q[LAST_STAGE] &&
        !disabled_q[LAST_STAGE];
    build_admit_single.time_stamp = context_q[LAST_STAGE].time_stamp;
    build_admit_single.block = context_q[LAST_STAGE].block;
    build_admit_single.crystal = crystal_q[LAST_STAGE];
    build_admit_single.energy = energy_s21;
    build_admit_single.position_x = x_q[LAST_STAGE];
    build_admit_single.position_y = y_q[LAST_STAGE];
    build_admit_single.flags = context_q[LAST_STAGE].flags;

    build_ctrl_event.valid = valid_q[LAST_STAGE] &&
        (invalid_q[LAST_STAGE] || disabled_q[LAST_STAGE]);
    build_ctrl_event.block = context_q[LAST_STAGE].block;
    build_ctrl_event.kind = invalid_q[LAST_STAGE] ? SINGLE_INVALID_ENERGY : SINGLE_DISABLED;
  end

  // Hits per block in the skid buffer or the pipeline
  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      leave_block[block] = valid_q[LAST_STAGE] && (context_q[LAST_STAGE].block == BLOCK_W'(block));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        if (lane_build_hit_valid[block] != leave_block[block]) begin
          inflight_q[block] <= lane_build_hit_valid[block] ?
              inflight_q[block] + 1'b1 : inflight_q[block] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      build_ctrl_block_empty[block] = (inflight_q[block] == '0) && !lane_build_hit_valid[block];
    end
  end

  assign build_ctrl_idle = &build_ctrl_block_empty;

  // Lane fields the builder does not use
  assign hit_unused = hit_s1;

  // Lanes never wait, so the skid ready only goes to the bound checker
  assign skid_ready_unused = intake_skid_ready;

endmodule
