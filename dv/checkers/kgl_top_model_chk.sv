// Lane hits and block builder singles against the reference model
module kgl_top_model_chk
  import kgl_pkg::*;
  import kgl_top_tb_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_BLOCKS-1:0] lane_build_hit_valid,
    input kgl_hit_t [NUM_BLOCKS-1:0] lane_build_hit,

    input logic build_admit_single_valid,
    input kgl_single_t build_admit_single
);

  localparam longint TIME_MODULUS = longint'(1) << TIME_W;

  // Records of one block closer than this are taken as the same record. Hits
  // of a block are at least 24 instants apart, and offsets move them by less
  // than 11 samples.
  localparam longint PAIRING_SPAN = 64 * 12;

  // A record left without a partner for this long is reported alone. Every
  // test ends with more than this many quiet cycles.
  localparam int WAIT_LIMIT = 2048;

  localparam int FIELD_CRYSTAL = 0;
  localparam int FIELD_ENERGY = 1;
  localparam int FIELD_X = 2;
  localparam int FIELD_Y = 3;
  localparam int FIELD_FLAGS = 4;

  kgl_hit_t    hit_queue    [NUM_BLOCKS][$];
  kgl_single_t single_queue [NUM_BLOCKS][$];
  int          hit_wait     [NUM_BLOCKS];
  int          single_wait  [NUM_BLOCKS];
  bit          trace;
  longint      hits_matched;
  longint      singles_matched;

  initial begin
    trace = $test$plusargs("trace_hits");
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      hit_wait[block] = 0;
      single_wait[block] = 0;
    end
    hits_matched = 0;
    singles_matched = 0;
  end

  function automatic longint time_difference(input longint a, input longint b);
    longint difference;
    difference = (a - b) & (TIME_MODULUS - 1);
    if (difference >= TIME_MODULUS / 2) begin
      difference -= TIME_MODULUS;
    end
    return difference;
  endfunction

  // The sign is applied by hand. Verilator 5.052 drops the extension of
  // $signed() on this field in builds that contain kgl_blockbuild.
  function automatic int channel_energy(input kgl_hit_t hit, input int channel);
    logic [ENERGY_CH_W-1:0] bits;
    bits = hit.energy[channel];
    return bits[ENERGY_CH_W-1] ? int'(bits) - (1 << ENERGY_CH_W) : int'(bits);
  endfunction

  function automatic string hit_text(input kgl_hit_t hit);
    return $sformatf(
        "time %0d energies %0d %0d %0d %0d timing channel %0d qualified %h flags %h",
        longint'(hit.time_stamp),
        channel_energy(hit, 0),
        channel_energy(hit, 1),
        channel_energy(hit, 2),
        channel_energy(hit, 3),
        hit.timing_channel,
        hit.qualified,
        4'(hit.flags)
    );
  endfunction

  function automatic string model_hit_text(input int model, input int block);
    return $sformatf(
        "time %0d energies %0d %0d %0d %0d timing channel %0d qualified %h flags %h",
        kgl_dpi_hit_time(model, block),
        kgl_dpi_hit_energy(model, block, 0),
        kgl_dpi_hit_energy(model, block, 1),
        kgl_dpi_hit_energy(model, block, 2),
        kgl_dpi_hit_energy(model, block, 3),
        kgl_dpi_hit_timing_channel(model, block),
        4'(kgl_dpi_hit_qualified(model, block)),
        4'(kgl_dpi_hit_flags(model, block))
    );
  endfunction

  function automatic string single_text(input kgl_single_t single);
    return $sformatf(
        "time %0d crystal %0d energy %0d X %0d Y %0d flags %h",
        longint'(single.time_stamp),
        single.crystal,
        single.energy,
        single.position_x,
        single.position_y,
        4'(single.flags)
    );
  endfunction

  function automatic string model_single_text(input int model, input int block);
    return $sformatf(
        "time %0d crystal %0d energy %0d X %0d Y %0d flags %h",
        kgl_dpi_built_time(model, block),
        kgl_dpi_built_field(model, block, FIELD_CRYSTAL),
        kgl_dpi_built_field(model, block, FIELD_ENERGY),
        kgl_dpi_built_field(model, block, FIELD_X),
        kgl_dpi_built_field(model, block, FIELD_Y),
        4'(kgl_dpi_built_field(model, block, FIELD_FLAGS))
    );
  endfunction

  // Block, timing channel, arrival count, time and energy sum of a matched hit
  function automatic void record_hit(input int model, input int block, input kgl_hit_t hit);
    int energy_sum;
    energy_sum = 0;
    for (int channel = 0; channel < 4; channel++) begin
      energy_sum += channel_energy(hit, channel);
    end
    $fdisplay(hit_record_file, "%0d %0d %0d %0d %0d", block, hit.timing_channel,
              kgl_dpi_hit_arrival(model, block), longint'(hit.time_stamp), energy_sum);
    hit_record_clear[block] = kgl_dpi_hit_arrival(model, block) - kgl_dpi_hit_instant(model, block);
  endfunction

  // Hits in order per block, paired by time
  function automatic void match_hits(input int model, input int block);
    while (hit_queue[block].size() > 0 && kgl_dpi_hit_count(model, block) > 0) begin
      string chip;
      string expected;
      longint order;

      chip = hit_text(hit_queue[block][0]);
      expected = model_hit_text(model, block);
      order = time_difference(longint'(hit_queue[block][0].time_stamp),
                              kgl_dpi_hit_time(model, block));
      if (trace) begin
        $display("model hit: block %0d arrival %0d %s", block, kgl_dpi_hit_arrival(model, block),
                 expected);
      end
      if (order > -PAIRING_SPAN && order < PAIRING_SPAN) begin
        if (chip != expected) begin
          kgl_dpi_check_note(model, $sformatf("hit block %0d: %s, the model has %s", block, chip,
                                              expected));
        end else begin
          hits_matched++;
          if (hit_record_file != 0) begin
            record_hit(model, block, hit_queue[block][0]);
          end
        end
        void'(hit_queue[block].pop_front());
        kgl_dpi_hit_pop(model, block);
        hit_wait[block] = 0;
      end else if (order < 0) begin
        kgl_dpi_check_note(model, $sformatf("hit block %0d: %s is not in the model", block, chip));
        void'(hit_queue[block].pop_front());
      end else begin
        kgl_dpi_check_note(model, $sformatf("hit block %0d: the chip has no hit at %s", block,
                                            expected));
        kgl_dpi_hit_pop(model, block);
      end
    end

    if (hit_queue[block].size() == 0 && kgl_dpi_hit_count(model, block) == 0) begin
      hit_wait[block] = 0;
    end else if (++hit_wait[block] > WAIT_LIMIT) begin
      hit_wait[block] = 0;
      if (hit_queue[block].size() > 0) begin
        kgl_dpi_check_note(model, $sformatf("hit block %0d: %s is not in the model", block,
                                            hit_text(hit_queue[block][0])));
        void'(hit_queue[block].pop_front());
      end else begin
        kgl_dpi_check_note(model, $sformatf("hit block %0d: the chip has no hit at %s", block,
                                            model_hit_text(model, block)));
        kgl_dpi_hit_pop(model, block);
      end
    end
  endfunction

  function automatic void match_singles(input int model, input int block);
    while (single_queue[block].size() > 0 && kgl_dpi_built_count(model, block) > 0) begin
      string chip;
      string expected;
      longint order;

      chip = single_text(single_queue[block][0]);
      expected = model_single_text(model, block);
      order = time_difference(longint'(single_queue[block][0].time_stamp),
                              kgl_dpi_built_time(model, block));
      if (order > -PAIRING_SPAN && order < PAIRING_SPAN) begin
        if (chip != expected) begin
          kgl_dpi_check_note(model, $sformatf("built single block %0d: %s, the model has %s",
                                              block, chip, expected));
        end else begin
          singles_matched++;
        end
        void'(single_queue[block].pop_front());
        kgl_dpi_built_pop(model, block);
        single_wait[block] = 0;
      end else if (order < 0) begin
        kgl_dpi_check_note(model, $sformatf("built single block %0d: %s is not in the model",
                                            block, chip));
        void'(single_queue[block].pop_front());
      end else begin
        kgl_dpi_check_note(model, $sformatf("built single block %0d: the chip has no single at %s",
                                            block, expected));
        kgl_dpi_built_pop(model, block);
      end
    end

    if (single_queue[block].size() == 0 && kgl_dpi_built_count(model, block) == 0) begin
      single_wait[block] = 0;
    end else if (++single_wait[block] > WAIT_LIMIT) begin
      single_wait[block] = 0;
      if (single_queue[block].size() > 0) begin
        kgl_dpi_check_note(model, $sformatf("built single block %0d: %s is not in the model",
                                            block, single_text(single_queue[block][0])));
        void'(single_queue[block].pop_front());
      end else begin
        kgl_dpi_check_note(model, $sformatf("built single block %0d: the chip has no single at %s",
                                            block, model_single_text(model, block)));
        kgl_dpi_built_pop(model, block);
      end
    end
  endfunction

  always @(posedge clk) begin
    int model;

    model = kgl_dpi_current();
    if (!rst_n || model < 0) begin
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        hit_queue[block].delete();
        single_queue[block].delete();
        hit_wait[block] = 0;
        single_wait[block] = 0;
      end
    end else begin
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        if (lane_build_hit_valid[block]) begin
          hit_queue[block].push_back(lane_build_hit[block]);
        end
      end
      if (build_admit_single_valid && 32'(build_admit_single.block) < NUM_BLOCKS) begin
        single_queue[int'(build_admit_single.block)].push_back(build_admit_single);
      end
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        match_hits(model, block);
        match_singles(model, block);
      end
    end
  end

  final begin
    $display("hits and built singles matching the model: %0d and %0d", hits_matched,
             singles_matched);
  end

endmodule
