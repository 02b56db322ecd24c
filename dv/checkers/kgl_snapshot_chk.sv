// Assertions on the snapshot ring, copy engine and packet buffer
module kgl_snapshot_chk
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 8,
    localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned SPACE_W       = SNAP_ADDR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Ring writes and instant markers
    input logic ring_write_s4,
    input logic [SEQ_W-1:0] ring_write_seq,
    input logic fresh_s4,

    // Hits
    input logic hitdet_cft_search_start,
    input logic [SEQ_W-1:0] hitdet_cft_search_seq,
    input logic hit_ended,
    input logic requested_q,
    input logic [SNAP_LEN_W-1:0] leaving_pre,

    // Copy engine
    input logic copy_start,
    input logic [SNAP_LEN_W-1:0] copy_length,
    input logic copy_read,
    input logic [SEQ_W-1:0] copy_source_q,
    input logic [SNAP_LEN_W-1:0] copy_left_q,
    input logic copy_write_q,
    input logic [SNAP_ADDR_W-1:0] fill_q,

    // Space and queue
    input logic [SPACE_W-1:0] free_q,
    input logic [SNAP_ADDR_W-1:0] head_q,
    input logic queue_ready,
    input logic queue_valid,
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic [SNAP_LEN_W-1:0] queue_head_length,

    // Egress side
    input logic snapshot_ctrl_drop,
    input logic lane_egress_snap_valid,
    input kgl_snap_desc_t lane_egress_snap_desc,
    input logic egress_lane_snap_pop,
    input logic egress_lane_snap_read,
    input logic [SNAP_ADDR_W-1:0] egress_lane_snap_address
);

  localparam int unsigned RING_DEPTH = 2 ** SEQ_W;
  localparam int unsigned SNAP_WORDS_MAX = 32;

  // Instants are numbered without wrap from the ring writes, so a ring word
  // can be traced to the instant that wrote it.
  longint newest_index;
  longint newest_index_next;
  logic [SEQ_W-1:0] newest_seq;
  longint slot_index[RING_DEPTH];
  bit slot_written[RING_DEPTH];
  bit slot_fresh[RING_DEPTH];
  longint open_index;
  longint leaving_index;
  longint copy_first_index;
  int copy_word;
  logic [SNAP_ADDR_W-1:0] region_start;
  int region_word;
  int used_words;
  logic copy_word_intact;
  logic copy_word_recent;
  logic copy_word_unbroken;
  logic copy_target_inside;

  assign newest_index_next = ring_write_s4 ?
      newest_index + longint'(SEQ_W'(ring_write_seq - newest_seq)) : newest_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_index <= longint'(RING_DEPTH);
      newest_seq   <= '0;
      slot_written <= '{default: 1'b0};
      used_words   <= 0;
    end else begin
      if (ring_write_s4) begin
        newest_index <= newest_index_next;
        newest_seq <= ring_write_seq;
        slot_index[ring_write_seq] <= newest_index_next;
        slot_written[ring_write_seq] <= 1'b1;
        slot_fresh[ring_write_seq] <= fresh_s4;
      end
      used_words <= used_words + (copy_start ? int'(copy_length) : 0) -
          (egress_lane_snap_pop ? int'(queue_head_length) : 0);
    end
  end

  // The arrival instant as the ring numbered it, followed to the copy
  always_ff @(posedge clk) begin
    if (hitdet_cft_search_start) begin
      open_index <= newest_index - longint'(SEQ_W'(newest_seq - hitdet_cft_search_seq));
    end
    if (hit_ended) begin
      leaving_index <= open_index;
    end
    if (copy_start) begin
      copy_first_index <= leaving_index - longint'(leaving_pre);
      copy_word <= 0;
      region_start <= fill_q + SNAP_ADDR_W'(copy_left_q) + SNAP_ADDR_W'(copy_write_q);
      region_word <= 0;
    end else begin
      if (copy_read) begin
        copy_word <= copy_word + 1;
      end
      if (copy_write_q) begin
        region_word <= region_word + 1;
      end
    end
  end

  // The word read is the instant meant, less than 256 instants old, and
  // only the first word of a window may follow a clear.
  always_comb begin
    longint expected;
    expected = copy_first_index + longint'(copy_word);
    copy_word_intact = slot_written[copy_source_q] && (slot_index[copy_source_q] == expected);
    copy_word_recent = newest_index_next - expected < longint'(RING_DEPTH);
    copy_word_unbroken = (copy_word == 0) || !slot_fresh[copy_source_q];
    copy_target_inside = fill_q == region_start + SNAP_ADDR_W'(region_word);
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Packet buffer space
  a_space_range :
  assert property (free_q <= SPACE_W'(SNAP_BUFFER_WORDS));
  a_space_conserved :
  assert property (int'(free_q) + used_words == int'(SNAP_BUFFER_WORDS));
  a_space_pointers :
  assert property (SNAP_ADDR_W'(fill_q + SNAP_ADDR_W'(copy_left_q) + SNAP_ADDR_W'(copy_write_q) -
                   head_q) == SNAP_ADDR_W'(used_words));
  a_copy_fits :
  assert property (copy_start |-> free_q >= SPACE_W'(copy_length));

  // Descriptor queue
  a_queue_no_overflow :
  assert property (copy_start |-> queue_ready);
  a_queue_range :
  assert property (queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH));
  a_pop_shown :
  assert property (egress_lane_snap_pop |-> lane_egress_snap_valid && queue_valid);
  a_desc_legal :
  assert property (lane_egress_snap_valid |->
      lane_egress_snap_desc.length != '0 &&
      lane_egress_snap_desc.length <= SNAP_LEN_W'(SNAP_WORDS_MAX) &&
      lane_egress_snap_desc.pre <= lane_egress_snap_desc.length);

  // The egress reads only inside the region of the shown descriptor
  a_read_in_head :
  assert property (egress_lane_snap_read |-> lane_egress_snap_valid &&
      SNAP_ADDR_W'(egress_lane_snap_address - lane_egress_snap_desc.address) <
      SNAP_ADDR_W'(lane_egress_snap_desc.length));

  // Copy reads and writes
  a_copy_word_intact :
  assert property (copy_read |-> copy_word_intact);
  a_copy_word_recent :
  assert property (copy_read |-> copy_word_recent);
  a_copy_word_unbroken :
  assert property (copy_read |-> copy_word_unbroken);
  a_copy_target_inside :
  assert property (copy_write_q |-> copy_target_inside);
  a_copy_length :
  assert property (copy_start |-> copy_length != '0 && copy_length <= SNAP_LEN_W'(SNAP_WORDS_MAX));

  // A hit never leaves busy while the previous snapshot waits for its window
  a_request_kept :
  assert property (hit_ended |-> !requested_q);

  // Known outputs
  a_known :
  assert property (!$isunknown({lane_egress_snap_valid, snapshot_ctrl_drop}));
  a_desc_known :
  assert property (lane_egress_snap_valid |-> !$isunknown(lane_egress_snap_desc));

endmodule
