// Shared declarations of the top-level testbench
package kgl_top_tb_pkg;

  // Reference model
  import "DPI-C" function int kgl_dpi_new(
    input int num_blocks,
    input int sample_width,
    input int merge_depth
  );
  import "DPI-C" function void kgl_dpi_reset(input int id);
  import "DPI-C" function int kgl_dpi_apb_write(
    input int id,
    input int address,
    input int data,
    input int strobe
  );
  import "DPI-C" function int kgl_dpi_apb_read(
    input  int id,
    input  int address,
    output int data
  );
  import "DPI-C" function void kgl_dpi_keep_hits(
    input int id,
    input int keep
  );
  import "DPI-C" function void kgl_dpi_hold_merge(
    input int id,
    input int hold
  );
  import "DPI-C" function void kgl_dpi_lane(
    input int id,
    input int block,
    input int valid,
    input int tag,
    input int sample
  );
  import "DPI-C" function void kgl_dpi_cycle(
    input int id,
    input int sync
  );
  import "DPI-C" function void kgl_dpi_finish(input int id);
  import "DPI-C" function int kgl_dpi_hit_count(
    input int id,
    input int block
  );
  import "DPI-C" function longint kgl_dpi_hit_time(
    input int id,
    input int block
  );
  import "DPI-C" function longint kgl_dpi_hit_arrival(
    input int id,
    input int block
  );
  import "DPI-C" function longint kgl_dpi_hit_instant(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_hit_energy(
    input int id,
    input int block,
    input int channel
  );
  import "DPI-C" function int kgl_dpi_hit_flags(
    input int id,
    input int block
  );
  import "DPI-C" function void kgl_dpi_hit_pop(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_hit_timing_channel(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_hit_qualified(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_current();
  import "DPI-C" function int kgl_dpi_built_count(
    input int id,
    input int block
  );
  import "DPI-C" function longint kgl_dpi_built_time(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_built_field(
    input int id,
    input int block,
    input int field
  );
  import "DPI-C" function void kgl_dpi_built_pop(
    input int id,
    input int block
  );
  import "DPI-C" function void kgl_dpi_check_note(
    input int id,
    input string text
  );
  import "DPI-C" function longint kgl_dpi_count(input int id);
  import "DPI-C" function int kgl_dpi_phase(input int id);
  import "DPI-C" function int kgl_dpi_idle(input int id);
  import "DPI-C" function int kgl_dpi_state(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_counter(
    input int id,
    input int block,
    input int offset
  );
  import "DPI-C" function int kgl_dpi_global_counter(
    input int id,
    input int address
  );
  import "DPI-C" function int kgl_dpi_block_exact(
    input int id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_warnings(
    input int id,
    input int kind
  );
  import "DPI-C" function int kgl_dpi_delay_line_edge(
    input int id,
    input int offset,
    input int dropped
  );
  import "DPI-C" function int kgl_dpi_expect_count(
    input int id,
    input int class_id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_observe(
    input int id,
    input longint data,
    input int last
  );
  import "DPI-C" function int kgl_dpi_check_errors(input int id);
  import "DPI-C" function string kgl_dpi_check_message(input int id);
  import "DPI-C" function int kgl_dpi_check_finish(input int id);
  import "DPI-C" function int kgl_dpi_check_skipped(
    input int id,
    input int class_id,
    input int block
  );
  import "DPI-C" function int kgl_dpi_list_cycle_length(
    input int id,
    input int waiting
  );
  import "DPI-C" function int kgl_dpi_list_cycle_block(
    input int id,
    input int waiting,
    input int index
  );
  import "DPI-C" function longint kgl_dpi_list_pair_bound(
    input int id,
    input int waiting,
    input int a,
    input int b
  );
  import "DPI-C" function int kgl_dpi_snapshot_round_beats(
    input int id,
    input int block
  );
  import "DPI-C" function longint kgl_dpi_snapshot_pair_bound(
    input int id,
    input int a,
    input int b
  );

  // Waveform generator
  import "DPI-C" function int kgl_wg_set_preset(input string name);
  import "DPI-C" function int kgl_wg_set_option(input string text);
  import "DPI-C" function int kgl_wg_set_seed(input int seed);
  import "DPI-C" function int kgl_wg_set_blocks(input int blocks);
  import "DPI-C" function int kgl_wg_set_width(input int width);
  import "DPI-C" function int kgl_wg_set_skew(
    input int lane,
    input int cycles
  );
  import "DPI-C" function int kgl_wg_create();
  import "DPI-C" function void kgl_wg_destroy(input int handle);
  import "DPI-C" function int kgl_wg_next_cycle(input int handle);
  import "DPI-C" function int kgl_wg_lane_valid(
    input int handle,
    input int lane
  );
  import "DPI-C" function int kgl_wg_lane_tag(
    input int handle,
    input int lane
  );
  import "DPI-C" function int kgl_wg_lane_sample(
    input int handle,
    input int lane
  );
  import "DPI-C" function int kgl_wg_pedestal(
    input int handle,
    input int channel
  );
  import "DPI-C" function int kgl_wg_truth_count(input int handle);
  import "DPI-C" function int kgl_wg_truth_block(
    input int handle,
    input int index
  );
  import "DPI-C" function real kgl_wg_truth_t0(
    input int handle,
    input int index
  );
  import "DPI-C" function int kgl_wg_truth_pair(
    input int handle,
    input int index
  );

  // Register sequences and packet fields
  import "DPI-C" function int kgl_seq_set(
    input string key,
    input int value
  );
  import "DPI-C" function int kgl_seq_set_block(
    input int block,
    input string key,
    input int value
  );
  import "DPI-C" function int kgl_seq_build(input string name);
  import "DPI-C" function int kgl_seq_next(
    output int kind,
    output int address,
    output int data,
    output int strobe,
    output int expect_error,
    output int check
  );
  import "DPI-C" function int kgl_seq_register_class(input int address);
  import "DPI-C" function int kgl_seq_counter_block(input int address);
  import "DPI-C" function int kgl_seq_counter_address(
    input int block,
    input string name
  );
  import "DPI-C" function int kgl_seq_global_address(input string name);
  import "DPI-C" function int kgl_seq_packet_type(input longint header);
  import "DPI-C" function int kgl_seq_packet_length(input longint header);
  import "DPI-C" function int kgl_seq_packet_block(input longint header);
  import "DPI-C" function int kgl_seq_expected_length(
    input int packet_type,
    input int num_blocks
  );
  import "DPI-C" function longint kgl_seq_single_time(input longint beat);
  import "DPI-C" function int kgl_seq_time_before(
    input longint a,
    input longint b
  );

  // Model classes and register classes, as the C side numbers them
  localparam int CLASS_PROMPT = 0;
  localparam int CLASS_DELAYED = 1;
  localparam int CLASS_SINGLES = 2;
  localparam int CLASS_SNAPSHOT = 3;
  localparam int CLASS_FRAME = 4;
  localparam int CLASSES = 5;
  localparam int REG_PLAIN = 0;
  localparam int REG_ACCEPTED = 1;
  localparam int REG_BUFFER_FULL = 2;
  localparam int REG_SINGLES_LIST_DROP = 3;
  localparam int REG_SNAPSHOT_DROP = 4;
  localparam int REG_BLOCK_STATUS = 5;
  localparam int REG_STATUS = 6;
  localparam int WARNINGS = 8;

  // Hit records of the chip that match the model, written by the record
  // checker while the file is open, and per block the count of the first
  // instant after the clear that the last recorded hit followed
  int hit_record_file = 0;
  longint hit_record_clear[64] = '{default: -1};

  localparam int PACKET_SINGLE = 0;
  localparam int PACKET_PROMPT = 1;
  localparam int PACKET_DELAYED = 2;
  localparam int PACKET_SNAPSHOT = 3;
  localparam int PACKET_FRAME_MARK = 4;
  localparam int PACKET_TYPES = 5;

  localparam int ACCESS_WRITE = 0;
  localparam int ACCESS_READ = 1;
  localparam int EXPECT_MODEL = -1;
  localparam int STROBE_ALL = 15;

  typedef enum int {
    LINK_FULL,
    LINK_10G,
    LINK_RANDOM,
    LINK_STALL,
    LINK_THROTTLED
  } link_profile_e;

  // Sink ready of the output stream. The 10 Gb/s link takes 25 beats in
  // every 72 cycles, paced by a credit that never stores more than one burst.
  class kgl_link;
    localparam int LINK_BEATS = 25;
    localparam int LINK_CYCLES = 72;
    localparam int RANDOM_READY_PERCENT = 60;

    link_profile_e profile = LINK_FULL;
    int credit = 0;
    longint unsigned stall_period = 40_000;
    longint unsigned stall_length = 20_000;
    int throttled_beats = 2;
    longint unsigned cycle = 0;

    function void set_profile(link_profile_e new_profile);
      profile = new_profile;
      credit  = 0;
    endfunction

    function void set_profile_number(int number);
      set_profile(link_profile_e'(number));
    endfunction

    // Ready for the next cycle; beat_taken reports a transfer in this one
    function bit next_ready(bit beat_taken);
      bit ready;
      int max_credit;

      cycle++;
      if (beat_taken) begin
        credit -= LINK_CYCLES;
      end
      credit += (profile == LINK_THROTTLED) ? throttled_beats : LINK_BEATS;
      max_credit = 2 * LINK_CYCLES;
      if (credit > max_credit) begin
        credit = max_credit;
      end

      ready = credit >= LINK_CYCLES;
      case (profile)
        LINK_FULL: ready = 1'b1;
        LINK_RANDOM: ready = ready && ($urandom_range(99) < RANDOM_READY_PERCENT);
        LINK_STALL: ready = ready && ((cycle % stall_period) >= stall_length);
        default: ;
      endcase
      return ready;
    endfunction
  endclass

endpackage
