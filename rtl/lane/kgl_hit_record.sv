// Hit record pipeline of the lane.
// When a hit leaves busy, its energies, CFT results and flags are captured in
// one cycle. Five stages then pick the timing channel (the qualified channel
// with the largest energy), look up its walk entry and form the crossing time,
// and the last one sends the record to the block builder or drops it as
// rejected pile-up or as a hit without a time.
module kgl_hit_record
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
#(
    parameter  int unsigned SAMPLE_WIDTH = 14,
    localparam int unsigned E_W          = SAMPLE_WIDTH + 10
) (
    input logic clk,
    input logic rst_n,

    input kgl_lane_cfg_t ctrl_lane_cfg,

    // Hit leaving busy, with the flags it collected
    input logic hitdet_record_launch,
    input logic [CHANNELS-1:0] hitdet_record_stuck,
    input logic hitdet_record_overrange,
    input logic hitdet_record_pileup,

    // Energy pick and CFT search results
    input logic signed [CHANNELS-1:0][E_W-1:0] shaper_record_energy,
    input logic [CHANNELS-1:0] cft_record_found,
    input logic [CHANNELS-1:0] cft_record_over,
    input logic [CHANNELS-1:0][FRACTION_W-1:0] cft_record_fraction,
    input kgl_count_t [CHANNELS-1:0] cft_record_ts,

    // Walk table
    output logic [4:0] record_cft_walk_index,
    input logic [WALK_W-1:0] cft_record_walk,

    // Drops, for the event strobes and the idle flag
    output logic record_hitdet_reject,
    output logic record_hitdet_no_time,
    output logic record_hitdet_busy,

    // Hits to the block builder
    output logic lane_build_hit_valid,
    output kgl_hit_t lane_build_hit
);

  localparam int unsigned STAGES = 5;

  logic [STAGES:1] valid_q;
  logic signed [E_W-1:0] energy_q[CHANNELS];
  logic [CHANNELS-1:0] found_q;
  logic [CHANNELS-1:0][FRACTION_W-1:0] fraction_q;
  kgl_count_t [CHANNELS-1:0] ts_q;
  logic [CHANNELS-1:0] qualified_q[STAGES:1];
  kgl_flags_t flags_q[STAGES:1];
  logic [CHANNELS-1:0][E_W-1:0] energy_bits_q[STAGES:2];

  logic [CHANNEL_W-1:0] pair_low_s2;
  logic [CHANNEL_W-1:0] pair_high_s2;
  logic pair_low_valid_s2;
  logic pair_high_valid_s2;
  logic signed [E_W-1:0] pair_low_energy_s2;
  logic signed [E_W-1:0] pair_high_energy_s2;
  logic [CHANNEL_W-1:0] timing_channel_q[STAGES:3];
  logic timed_s3;
  logic signed [E_W-1:0] timing_energy_s3;
  logic found_s4;
  logic [FRACTION_W-1:0] fraction_s4;
  kgl_count_t ts_s4;
  logic signed [E_W-1:0] timing_energy_s4;
  logic signed [E_W-1:0] shifted_s4;
  logic timed_s4;
  logic [4:0] walk_bin_s4;
  logic drop_no_time_s5;
  kgl_time_t crossing_time_s5;
  logic signed [WALK_W-1:0] walk_s5;
  logic drop_reject;
  logic drop_no_time;

  kgl_lane_cfg_t cfg_unused;

  // s1 capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], hitdet_record_launch};
    end
  end

  always_ff @(posedge clk) begin
    if (hitdet_record_launch) begin
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        energy_q[channel] <= shaper_record_energy[channel];
      end
      found_q <= cft_record_found;
      fraction_q <= cft_record_fraction;
      ts_q <= cft_record_ts;
      qualified_q[1] <= cft_record_over & ~hitdet_record_stuck;
      flags_q[1] <= '{
          reserved: 1'b0,
          stuck: |hitdet_record_stuck,
          overrange: hitdet_record_overrange,
          pileup: hitdet_record_pileup
      };
    end
  end

  // s2 best of channels 0 and 1, and of 2 and 3, lower channel on a tie
  always_ff @(posedge clk) begin
    logic [CHANNELS-1:0] qualified;
    qualified = qualified_q[1];
    pair_low_valid_s2  <= qualified[0] || qualified[1];
    pair_high_valid_s2 <= qualified[2] || qualified[3];
    if (qualified[1] && (!qualified[0] || (energy_q[1] > energy_q[0]))) begin
      pair_low_s2 <= 2'd1;
      pair_low_energy_s2 <= energy_q[1];
    end else begin
      pair_low_s2 <= 2'd0;
      pair_low_energy_s2 <= energy_q[0];
    end
    if (qualified[3] && (!qualified[2] || (energy_q[3] > energy_q[2]))) begin
      pair_high_s2 <= 2'd3;
      pair_high_energy_s2 <= energy_q[3];
    end else begin
      pair_high_s2 <= 2'd2;
      pair_high_energy_s2 <= energy_q[2];
    end
    for (int channel = 0; channel < int'(CHANNELS); channel++) begin
      energy_bits_q[2][channel] <= energy_q[channel];
    end
    qualified_q[2] <= qualified_q[1];
    flags_q[2] <= flags_q[1];
  end

  // s3 timing channel
  always_ff @(posedge clk) begin
    timed_s3 <= pair_low_valid_s2 || pair_high_valid_s2;
    if (pair_high_valid_s2 && (!pair_low_valid_s2 || (pair_high_energy_s2 > pair_low_energy_s2)))
    begin
      timing_channel_q[3] <= pair_high_s2;
      timing_energy_s3 <= pair_high_energy_s2;
    end else begin
      timing_channel_q[3] <= pair_low_s2;
      timing_energy_s3 <= pair_low_energy_s2;
    end
    energy_bits_q[3] <= energy_bits_q[2];
    qualified_q[3] <= qualified_q[2];
    flags_q[3] <= flags_q[2];
  end

  // s4 crossing of the timing channel, walk bin shift
  always_ff @(posedge clk) begin
    timed_s4 <= timed_s3;
    found_s4 <= found_q[timing_channel_q[3]];
    fraction_s4 <= fraction_q[timing_channel_q[3]];
    ts_s4 <= ts_q[timing_channel_q[3]];
    timing_energy_s4 <= timing_energy_s3;
    shifted_s4 <= timing_energy_s3 >>> ctrl_lane_cfg.walk_shift;
    timing_channel_q[4] <= timing_channel_q[3];
    energy_bits_q[4] <= energy_bits_q[3];
    qualified_q[4] <= qualified_q[3];
    flags_q[4] <= flags_q[3];
  end

  // s5 walk entry and crossing time. A positive energy stays positive after
  // the shift, so the bin saturates on any bit above the low five.
  always_comb begin
    walk_bin_s4 = shifted_s4[4:0];
    if (timing_energy_s4[E_W-1] || (timing_energy_s4 == '0)) begin
      walk_bin_s4 = '0;
    end else if (shifted_s4[E_W-1:5] != '0) begin
      walk_bin_s4 = 5'(WALK_ENTRIES - 1);
    end
  end

  assign record_cft_walk_index = walk_bin_s4;

  always_ff @(posedge clk) begin
    drop_no_time_s5 <= !timed_s4 || !found_s4;
    crossing_time_s5 <= {ts_s4, FRACTION_W'(0)} - {{(TIME_W - FRACTION_W) {1'b0}}, fraction_s4};
    walk_s5 <= ctrl_lane_cfg.table_bypass ? '0 : cft_record_walk;
    timing_channel_q[5] <= timing_channel_q[4];
    energy_bits_q[5] <= energy_bits_q[4];
    qualified_q[5] <= qualified_q[4];
    flags_q[5] <= flags_q[4];
  end

  // s6 hit record or drop. A rejected pile-up hit is counted once, as
  // pile-up, even when it also has no time.
  assign drop_reject  = flags_q[STAGES].pileup && ctrl_lane_cfg.pileup_reject;
  assign drop_no_time = !drop_reject && drop_no_time_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_build_hit_valid <= 1'b0;
    end else begin
      lane_build_hit_valid <= valid_q[STAGES] && !drop_reject && !drop_no_time;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[STAGES]) begin
      lane_build_hit.time_stamp <= crossing_time_s5 +
          {{(TIME_W - WALK_W) {walk_s5[WALK_W-1]}}, walk_s5};
      for (int channel = 0; channel < int'(CHANNELS); channel++) begin
        // An element of a packed array is unsigned even when the array is
        // declared signed, so the sign is copied by hand
        lane_build_hit.energy[channel] <= {
          {(ENERGY_CH_W - E_W + 1) {energy_bits_q[STAGES][channel][E_W-1]}},
          energy_bits_q[STAGES][channel][E_W-2:0]
        };
      end
      lane_build_hit.timing_channel <= timing_channel_q[STAGES];
      lane_build_hit.qualified <= qualified_q[STAGES];
      lane_build_hit.flags <= flags_q[STAGES];
    end
  end

  assign record_hitdet_reject = valid_q[STAGES] && drop_reject;
  assign record_hitdet_no_time = valid_q[STAGES] && drop_no_time;
  assign record_hitdet_busy = valid_q != '0;

  // Only the walk and reject fields are read here
  assign cfg_unused = ctrl_lane_cfg;

endmodule
