// Anger position of a block hit.
// We sum the four channel energies, normalise the sum to 16 bits at its
// leading one and take its reciprocal from a 128-entry seed table and one
// Newton-Raphson step. The Anger numerators are scaled by the same shift and
// multiplied by the reciprocal to give X and Y on a 64 x 64 grid. Every stage
// holds one add or one 16 x 16 multiply, and the pipeline never stalls.
module kgl_build_anger
  import kgl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic intake_anger_valid_s1,
    input logic signed [CHANNELS-1:0][ENERGY_CH_W-1:0] intake_anger_energy_s1,

    output logic anger_build_valid_s13,
    output logic anger_build_invalid_s13,
    output logic [ENERGY_SUM_W-2:0] anger_build_sum_s13,
    output logic [POSITION_W-1:0] anger_build_x_s13,
    output logic [POSITION_W-1:0] anger_build_y_s13
);

  localparam int unsigned PAIR_W = ENERGY_CH_W + 1;
  localparam int unsigned SUM_W = ENERGY_SUM_W;
  localparam int unsigned MAGNITUDE_W = SUM_W - 1;
  localparam int unsigned LEAD_W = $clog2(MAGNITUDE_W);
  localparam int unsigned NORM_SHIFT = 15;
  localparam int unsigned WIDE_W = SUM_W + NORM_SHIFT;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned NUMERATOR_W = 17;
  localparam int unsigned SEED_INDEX_W = 7;
  localparam int unsigned SEED_ENTRIES = 1 << SEED_INDEX_W;
  localparam int unsigned CORRECTION_W = RECIP_W + 1;
  localparam int unsigned PRODUCT_W = 2 * RECIP_W;
  localparam int unsigned UPPER_W = PRODUCT_W - RECIP_W + 2;
  localparam int unsigned OFFSET_SHIFT = 10;
  localparam int unsigned OFFSET_W = UPPER_W - OFFSET_SHIFT;
  localparam int unsigned LAST_STAGE = 13;

  typedef logic [SEED_ENTRIES-1:0][RECIP_W-1:0] seed_table_t;

  // SEED[i] = floor(2^31 / (32768 + 256*i + 128) + 1/2)
  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    for (int index = 0; index < int'(SEED_ENTRIES); index++) begin
      longint unsigned divisor;
      divisor = 64'd32768 + 64'd256 * longint'(index) + 64'd128;
      table_value[index] = RECIP_W'(((64'd1 << 32) + divisor) / (2 * divisor));
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED = seed_table();

  // Clamp to the 17-bit signed range -65536 to 65535
  function automatic logic signed [NUMERATOR_W-1:0] clamp_numerator(
      input logic signed [WIDE_W-1:0] value);
    logic all_ones;
    logic all_zeros;
    all_ones  = &value[WIDE_W-1:NUMERATOR_W-1];
    all_zeros = ~|value[WIDE_W-1:NUMERATOR_W-1];
    if (all_ones || all_zeros) begin
      return value[NUMERATOR_W-1:0];
    end else if (value[WIDE_W-1]) begin
      return {1'b1, {(NUMERATOR_W - 1) {1'b0}}};
    end else begin
      return {1'b0, {(NUMERATOR_W - 1) {1'b1}}};
    end
  endfunction

  // Clamp 32 + offset to 0..63
  function automatic logic [POSITION_W-1:0] position_of(input logic signed [OFFSET_W-1:0] offset);
    logic signed [OFFSET_W:0] position;
    position = {offset[OFFSET_W-1], offset} + (OFFSET_W + 1)'(32);
    if (position[OFFSET_W]) begin
      return '0;
    end else if (position > (OFFSET_W + 1)'(63)) begin
      return '1;
    end else begin
      return position[POSITION_W-1:0];
    end
  endfunction

  logic [LAST_STAGE:2] valid_q;

  logic [CHANNELS-1:0][PAIR_W-1:0] energy_wide_s1;

  logic signed [PAIR_W-1:0] pair01_s2;
  logic signed [PAIR_W-1:0] pair23_s2;
  logic signed [PAIR_W-1:0] pair13_s2;
  logic signed [PAIR_W-1:0] pair02_s2;

  logic signed [SUM_W-1:0] sum_s3;
  logic signed [SUM_W-1:0] numerator_x_s3;
  logic signed [SUM_W-1:0] numerator_y_s3;

  logic invalid_s4;
  logic [MAGNITUDE_W-1:0] sum_s4;
  logic [LEAD_W-1:0] lead_s4;
  logic signed [SUM_W-1:0] numerator_x_s4;
  logic signed [SUM_W-1:0] numerator_y_s4;
  logic [LEAD_W-1:0] lead_next;

  logic [RECIP_W-1:0] mantissa_next;
  logic signed [WIDE_W-1:0] numerator_x_wide;
  logic signed [WIDE_W-1:0] numerator_y_wide;

  logic invalid_s5;
  logic [MAGNITUDE_W-1:0] sum_s5;
  logic [RECIP_W-1:0] mantissa_s5;
  logic signed [WIDE_W-1:0] numerator_x_s5;
  logic signed [WIDE_W-1:0] numerator_y_s5;

  logic invalid_s6;
  logic [MAGNITUDE_W-1:0] sum_s6;
  logic [RECIP_W-1:0] mantissa_s6;
  logic [RECIP_W-1:0] seed_s6;
  logic signed [NUMERATOR_W-1:0] numerator_x_s6;
  logic signed [NUMERATOR_W-1:0] numerator_y_s6;

  logic invalid_s7;
  logic [MAGNITUDE_W-1:0] sum_s7;
  logic [PRODUCT_W-1:0] estimate_s7;
  logic [RECIP_W-1:0] seed_s7;
  logic signed [NUMERATOR_W-1:0] numerator_x_s7;
  logic signed [NUMERATOR_W-1:0] numerator_y_s7;

  logic [CORRECTION_W-1:0] correction_next;

  logic invalid_s8;
  logic [MAGNITUDE_W-1:0] sum_s8;
  logic [CORRECTION_W-1:0] correction_s8;
  logic [RECIP_W-1:0] seed_s8;
  logic signed [NUMERATOR_W-1:0] numerator_x_s8;
  logic signed [NUMERATOR_W-1:0] numerator_y_s8;

  logic invalid_s9;
  logic [MAGNITUDE_W-1:0] sum_s9;
  logic [RECIP_W-1:0] refine_s9;
  logic correction_top_s9;
  logic [RECIP_W-1:0] seed_s9;
  logic signed [NUMERATOR_W-1:0] numerator_x_s9;
  logic signed [NUMERATOR_W-1:0] numerator_y_s9;

  logic [RECIP_W:0] reciprocal_full;

  logic invalid_s10;
  logic [MAGNITUDE_W-1:0] sum_s10;
  logic [RECIP_W-1:0] reciprocal_s10;
  logic signed [NUMERATOR_W-1:0] numerator_x_s10;
  logic signed [NUMERATOR_W-1:0] numerator_y_s10;

  logic invalid_s11;
  logic [MAGNITUDE_W-1:0] sum_s11;
  logic [RECIP_W-1:0] reciprocal_s11;
  logic [RECIP_W-1:0] product_x_s11;
  logic [RECIP_W-1:0] product_y_s11;
  logic negative_x_s11;
  logic negative_y_s11;

  logic invalid_s12;
  logic [MAGNITUDE_W-1:0] sum_s12;
  logic signed [OFFSET_W-1:0] offset_x_s12;
  logic signed [OFFSET_W-1:0] offset_y_s12;

  logic invalid_s13;
  logic [MAGNITUDE_W-1:0] sum_s13;
  logic [POSITION_W-1:0] x_s13;
  logic [POSITION_W-1:0] y_s13;

  // Stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST_STAGE-1:2], intake_anger_valid_s1};
    end
  end

  // s2 pair sums
  // Sign extension is written out as bit replication. Verilator 5.052
  // zero-extends a cast of $signed() on an element of this signed 2-D array
  // once $bits(kgl_hit_t) appears anywhere in the design, which made every
  // hit with a negative channel an invalid sum.
  always_comb begin
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      energy_wide_s1[channel] = {
        intake_anger_energy_s1[channel][ENERGY_CH_W-1], intake_anger_energy_s1[channel]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (intake_anger_valid_s1) begin
      pair01_s2 <= energy_wide_s1[0] + energy_wide_s1[1];
      pair23_s2 <= energy_wide_s1[2] + energy_wide_s1[3];
      pair13_s2 <= energy_wide_s1[1] + energy_wide_s1[3];
      pair02_s2 <= energy_wide_s1[0] + energy_wide_s1[2];
    end
  end

  // s3 sum and numerators
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      sum_s3 <= {pair01_s2[PAIR_W-1], pair01_s2} + {pair23_s2[PAIR_W-1], pair23_s2};
      numerator_x_s3 <= {pair13_s2[PAIR_W-1], pair13_s2} - {pair02_s2[PAIR_W-1], pair02_s2};
      numerator_y_s3 <= {pair23_s2[PAIR_W-1], pair23_s2} - {pair01_s2[PAIR_W-1], pair01_s2};
    end
  end

  // s4 leading one
  always_comb begin
    lead_next = '0;
    for (int bit_index = 0; bit_index < int'(MAGNITUDE_W); bit_index++) begin
      if (sum_s3[bit_index]) begin
        lead_next = LEAD_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      invalid_s4     <= sum_s3[SUM_W-1] || (sum_s3 == '0);
      sum_s4         <= sum_s3[MAGNITUDE_W-1:0];
      lead_s4        <= lead_next;
      numerator_x_s4 <= numerator_x_s3;
      numerator_y_s4 <= numerator_y_s3;
    end
  end

  // s5 normalisation, (v << 15) >> p covers both shift directions
  assign mantissa_next = RECIP_W'((WIDE_W'(sum_s4) << NORM_SHIFT) >> lead_s4);
  assign numerator_x_wide = $signed(
      {{(WIDE_W - SUM_W) {numerator_x_s4[SUM_W-1]}}, numerator_x_s4} << NORM_SHIFT
  ) >>> lead_s4;
  assign numerator_y_wide = $signed(
      {{(WIDE_W - SUM_W) {numerator_y_s4[SUM_W-1]}}, numerator_y_s4} << NORM_SHIFT
  ) >>> lead_s4;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      invalid_s5     <= invalid_s4;
      sum_s5         <= sum_s4;
      mantissa_s5    <= mantissa_next;
      numerator_x_s5 <= numerator_x_wide;
      numerator_y_s5 <= numerator_y_wide;
    end
  end

  // s6 seed and numerator clamp
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      invalid_s6     <= invalid_s5;
      sum_s6         <= sum_s5;
      mantissa_s6    <= mantissa_s5;
      seed_s6        <= SEED[mantissa_s5[RECIP_W-2-:SEED_INDEX_W]];
      numerator_x_s6 <= clamp_numerator(numerator_x_s5);
      numerator_y_s6 <= clamp_numerator(numerator_y_s5);
    end
  end

  // s7 first estimate M * r0
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      invalid_s7     <= invalid_s6;
      sum_s7         <= sum_s6;
      estimate_s7    <= PRODUCT_W'(mantissa_s6) * PRODUCT_W'(seed_s6);
      seed_s7        <= seed_s6;
      numerator_x_s7 <= numerator_x_s6;
      numerator_y_s7 <= numerator_y_s6;
    end
  end

  // s8 error term, e = 2^32 - M * r0 fits 32 bits because M * r0 is never 0
  assign correction_next = CORRECTION_W'((-estimate_s7) >> NORM_SHIFT);

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      invalid_s8     <= invalid_s7;
      sum_s8         <= sum_s7;
      correction_s8  <= correction_next;
      seed_s8        <= seed_s7;
      numerator_x_s8 <= numerator_x_s7;
      numerator_y_s8 <= numerator_y_s7;
    end
  end

  // s9 Newton-Raphson product, split at bit 16 to stay 16 x 16
  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      invalid_s9 <= invalid_s8;
      sum_s9 <= sum_s8;
      refine_s9         <= RECIP_W'((PRODUCT_W'(seed_s8) * PRODUCT_W'(correction_s8[RECIP_W-1:0])) >>
          RECIP_W);
      correction_top_s9 <= correction_s8[RECIP_W];
      seed_s9 <= seed_s8;
      numerator_x_s9 <= numerator_x_s8;
      numerator_y_s9 <= numerator_y_s8;
    end
  end

  // s10 reciprocal r1
  assign reciprocal_full = (RECIP_W + 1)'(refine_s9) +
      (correction_top_s9 ? (RECIP_W + 1)'(seed_s9) : '0);

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      invalid_s10     <= invalid_s9;
      sum_s10         <= sum_s9;
      reciprocal_s10  <= reciprocal_full[RECIP_W] ? '1 : reciprocal_full[RECIP_W-1:0];
      numerator_x_s10 <= numerator_x_s9;
      numerator_y_s10 <= numerator_y_s9;
    end
  end

  // s11 numerator products on the low 16 bits
  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      invalid_s11 <= invalid_s10;
      sum_s11 <= sum_s10;
      reciprocal_s11 <= reciprocal_s10;
      product_x_s11  <= RECIP_W'((PRODUCT_W'(numerator_x_s10[RECIP_W-1:0]) *
          PRODUCT_W'(reciprocal_s10)) >> RECIP_W);
      product_y_s11  <= RECIP_W'((PRODUCT_W'(numerator_y_s10[RECIP_W-1:0]) *
          PRODUCT_W'(reciprocal_s10)) >> RECIP_W);
      negative_x_s11 <= numerator_x_s10[NUMERATOR_W-1];
      negative_y_s11 <= numerator_y_s10[NUMERATOR_W-1];
    end
  end

  // s12 sign weight of the numerator, -2^16 * r1, keeping product bits 32:26
  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      invalid_s12 <= invalid_s11;
      sum_s12 <= sum_s11;
      offset_x_s12 <= OFFSET_W'((UPPER_W'(product_x_s11) -
          (negative_x_s11 ? UPPER_W'(reciprocal_s11) : '0)) >> OFFSET_SHIFT);
      offset_y_s12 <= OFFSET_W'((UPPER_W'(product_y_s11) -
          (negative_y_s11 ? UPPER_W'(reciprocal_s11) : '0)) >> OFFSET_SHIFT);
    end
  end

  // s13 X and Y
  always_ff @(posedge clk) begin
    if (valid_q[12]) begin
      invalid_s13 <= invalid_s12;
      sum_s13     <= sum_s12;
      x_s13       <= position_of(offset_x_s12);
      y_s13       <= position_of(offset_y_s12);
    end
  end

  assign anger_build_valid_s13   = valid_q[LAST_STAGE];
  assign anger_build_invalid_s13 = invalid_s13;
  assign anger_build_sum_s13     = sum_s13;
  assign anger_build_x_s13       = x_s13;
  assign anger_build_y_s13       = y_s13;

endmodule
