// Coincidence window processor, used for the prompt and the delayed window.
// Singles enter a ring in merged order, and each new one is compared with
// every live entry in one stage to count partners and track the
// highest-energy partner on both sides. An entry closes once the progress
// passes its time plus the window and reports its pairs with earlier entries,
// one per cycle in ring order, and it is freed after twice the window.
module kgl_coinc_window
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS   = 32,
    parameter int unsigned LOCAL_BLOCKS = 16,
    parameter int unsigned GAP_SPANS    = 4,
    parameter bit          DELAYED      = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Run-static settings
    input logic                                             enable,
    input kgl_policy_e                                      policy,
    input logic        [COINC_WINDOW_W-1:0]                 window,
    input logic        [      ENERGY_W-1:0]                 energy_low,
    input logic        [      ENERGY_W-1:0]                 energy_high,
    input logic        [    NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] pair_map,
    input logic                                             position,
    input logic                                             gap_enable,

    // Gaps widened by the window on both sides, so a span meets one when
    // its earlier time is at or below the end and its later time at or
    // above the start
    input kgl_gap_t [GAP_SPANS-1:0] gaps,

    // Stream in merged order; a copy carries its delayed time in in_time
    input  logic             in_valid,
    output logic             in_ready,
    input  kgl_ring_single_t in_single,
    input  logic             in_copy,
    input  kgl_time_t        in_time,
    input  kgl_time_t        in_progress,

    // Records
    output logic       out_valid,
    input  logic       out_ready,
    output kgl_coinc_t out_record,

    output logic      event_killed,
    output logic      event_withheld,
    output logic      event_overflow,
    output kgl_time_t decided_progress,
    output logic      idle
);

  localparam int unsigned KINDS = DELAYED ? 2 : 1;
  localparam int unsigned ENTRIES = 1 << $clog2(KINDS * NUM_BLOCKS);
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned SEQ_W = INDEX_W + 1;
  localparam int unsigned BEST_STAGES = (INDEX_W + 1) / 2;
  localparam int unsigned PROGRESS_DELAY = BEST_STAGES + 3;
  localparam int unsigned SPAN_W = COINC_WINDOW_W + 1;
  localparam int unsigned BLOCK_INDEX_W = $clog2(NUM_BLOCKS);

  typedef struct packed {
    kgl_ring_single_t single;
    logic             copy;
    kgl_time_t        stream_time;
  } item_t;

  typedef logic [BLOCK_INDEX_W-1:0] block_index_t;

  // The chip owns the ring blocks of its position
  function automatic logic owned(input logic [RING_BLOCK_W-1:0] block);
    return (32'(block) >= LOCAL_BLOCKS) == position;
  endfunction
  typedef logic [1:0] partners_t;
  localparam partners_t PARTNERS_ONE = 2'd1;
  localparam partners_t PARTNERS_MANY = 2'd2;

  // Input skid
  item_t skid_in_item;
  item_t skid_item;
  logic  skid_valid;
  logic  skid_ready;
  logic  skid_kind;

  assign skid_in_item = '{single: in_single, copy: in_copy, stream_time: in_time};

  kgl_skid #(
      .WIDTH($bits(item_t))
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (skid_in_item),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_item)
  );

  assign skid_kind = DELAYED ? skid_item.copy : 1'b0;

  // Window array
  // Every array here is packed, because the entries are compared in parallel
  // and synthesis must see flops rather than infer a memory.
  logic             [ENTRIES-1:0]                              alive_q;
  kgl_ring_single_t [ENTRIES-1:0]                              entry_single_q;
  kgl_time_t        [ENTRIES-1:0]                              entry_time;
  logic             [ENTRIES-1:0]                              entry_copy_q;
  logic             [ENTRIES-1:0]                              entry_wrap_q;
  logic             [ENTRIES-1:0][   ENTRIES-1:0]              earlier_mask_q;
  partners_t        [ENTRIES-1:0]                              earlier_count_q;
  partners_t        [ENTRIES-1:0]                              later_count_q;
  logic             [ENTRIES-1:0]                              best_earlier_valid_q;
  logic             [ENTRIES-1:0][   INDEX_W-1:0]              best_earlier_index_q;
  logic             [ENTRIES-1:0][  ENERGY_W-1:0]              best_earlier_energy_q;
  logic             [ENTRIES-1:0]                              best_later_valid_q;
  logic             [ENTRIES-1:0][   INDEX_W-1:0]              best_later_index_q;
  logic             [ENTRIES-1:0][  ENERGY_W-1:0]              best_later_energy_q;
  logic             [ENTRIES-1:0][  ENERGY_W-1:0]              entry_energy;
  logic             [ENTRIES-1:0][     SEQ_W-1:0]              entry_seq;

  logic             [  SEQ_W-1:0]                              write_ptr_q;
  logic             [  SEQ_W-1:0]                              close_ptr_q;
  logic             [  SEQ_W-1:0]                              free_ptr_q;
  logic             [INDEX_W-1:0]                              write_index;
  logic             [INDEX_W-1:0]                              close_index;
  logic             [INDEX_W-1:0]                              free_index;
  logic                                                        ring_full;

  // Last entry of each block and kind, for the overflow rule
  kgl_time_t        [  KINDS-1:0][NUM_BLOCKS-1:0]              last_time_q;
  logic             [  KINDS-1:0][NUM_BLOCKS-1:0]              last_valid_q;
  logic             [  KINDS-1:0][NUM_BLOCKS-1:0][INDEX_W-1:0] last_index_q;

  kgl_time_t                                                   skid_last_time;

  assign skid_last_time = last_time_q[skid_kind][block_index_t'(skid_item.single.block)];
  assign write_index = write_ptr_q[INDEX_W-1:0];
  assign close_index = close_ptr_q[INDEX_W-1:0];
  assign free_index = free_ptr_q[INDEX_W-1:0];
  assign ring_full = (write_ptr_q - free_ptr_q) == SEQ_W'(ENTRIES);

  // Stage 1: last entry of the block, energy window and pair map row
  logic                       valid_s1;
  item_t                      item_s1;
  logic                       kind_s1;
  kgl_time_t                  time_before_s1;
  kgl_time_t                  last_difference_s1;
  logic                       energy_ok_s1;
  logic      [NUM_BLOCKS-1:0] allowed_s1;
  logic                       load_s1;
  logic                       same_as_s1;
  logic                       same_as_s2;

  // Stage 2: issue into the array
  logic                       valid_s2;
  item_t                      item_s2;
  logic                       kind_s2;
  kgl_time_t                  time_before_s2;
  kgl_time_t                  last_difference_s2;
  logic                       energy_ok_s2;
  logic      [NUM_BLOCKS-1:0] allowed_s2;
  logic                       overflow_s2;
  logic                       takes_part_s2;
  logic                       hold_s2;
  logic                       move_s2;
  logic                       enter_s2;
  logic                       move_s1;

  logic      [    SPAN_W-1:0] double_window;

  assign double_window = {window, 1'b0};

  // Same block and kind still ahead in the pipeline means last_time_q is stale
  assign same_as_s1 = valid_s1 && (kind_s1 == skid_kind) &&
      (item_s1.single.block == skid_item.single.block);
  assign same_as_s2 = valid_s2 && (kind_s2 == skid_kind) &&
      (item_s2.single.block == skid_item.single.block);

  assign takes_part_s2 = enable && energy_ok_s2;
  assign overflow_s2 = last_valid_q[kind_s2][block_index_t'(item_s2.single.block)] &&
      (last_difference_s2[TIME_W-1:SPAN_W] == '0) &&
      (last_difference_s2[SPAN_W-1:0] <= double_window);
  assign hold_s2 = takes_part_s2 && !overflow_s2 && ring_full;
  assign move_s2 = valid_s2 && !hold_s2;
  assign enter_s2 = move_s2 && takes_part_s2 && !overflow_s2;
  assign move_s1 = valid_s1 && (!valid_s2 || move_s2);
  assign load_s1 = skid_valid && (!valid_s1 || move_s1) && !same_as_s1 && !same_as_s2;
  assign skid_ready = load_s1;

  assign event_overflow = move_s2 && takes_part_s2 && overflow_s2 && owned(item_s2.single.block);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      if (load_s1) begin
        valid_s1 <= 1'b1;
      end else if (move_s1) begin
        valid_s1 <= 1'b0;
      end
      if (move_s1) begin
        valid_s2 <= 1'b1;
      end else if (move_s2) begin
        valid_s2 <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_s1) begin
      item_s1 <= skid_item;
      kind_s1 <= skid_kind;
      time_before_s1 <= skid_item.stream_time - 1'b1;
      last_difference_s1 <= skid_item.stream_time - skid_last_time;
      energy_ok_s1       <= (skid_item.single.energy >= energy_low) &&
          (skid_item.single.energy <= energy_high);
      // Pair map, both bits, and never the single's own block
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        allowed_s1[block] <= pair_map[block_index_t'(skid_item.single.block)][block] &&
            pair_map[block][block_index_t'(skid_item.single.block)] &&
            (RING_BLOCK_W'(block) != skid_item.single.block);
      end
    end
    if (move_s1) begin
      item_s2            <= item_s1;
      kind_s2            <= kind_s1;
      time_before_s2     <= time_before_s1;
      last_difference_s2 <= last_difference_s1;
      energy_ok_s2       <= energy_ok_s1;
      allowed_s2         <= allowed_s1;
    end
  end

  // Progress behind the issue point
  // Everything before the oldest single not yet issued has been issued, so
  // its time less one is a progress even when the input is stalled. The value
  // is then delayed until those singles have updated the array.
  kgl_time_t progress_issue;
  kgl_time_t progress_delay_q  [PROGRESS_DELAY];
  kgl_time_t window_progress_q;
  kgl_time_t free_progress_q;

  always_comb begin
    if (valid_s2) begin
      progress_issue = time_before_s2;
    end else if (valid_s1) begin
      progress_issue = time_before_s1;
    end else if (skid_valid) begin
      progress_issue = skid_item.stream_time - 1'b1;
    end else begin
      progress_issue = in_progress;
    end
  end

  always_ff @(posedge clk) begin
    progress_delay_q[0] <= progress_issue;
    for (int stage = 1; stage < int'(PROGRESS_DELAY); stage++) begin
      progress_delay_q[stage] <= progress_delay_q[stage-1];
    end
    window_progress_q <= progress_delay_q[PROGRESS_DELAY-1] - kgl_time_t'(window);
    free_progress_q   <= progress_delay_q[PROGRESS_DELAY-1] - kgl_time_t'(double_window);
  end

  // Stage 3: time differences to every entry
  logic                           valid_s3;
  logic      [       INDEX_W-1:0] index_s3;
  item_t                          item_s3;
  logic      [    NUM_BLOCKS-1:0] allowed_s3;

  // Stage 4: candidates and updates
  logic                           valid_s4;
  logic      [       INDEX_W-1:0] index_s4;
  logic      [      ENERGY_W-1:0] energy_s4;
  logic      [       ENTRIES-1:0] eligible_s4;
  logic      [       ENTRIES-1:0] near_s4;
  logic      [COINC_WINDOW_W-1:0] offset_s4    [ENTRIES];
  logic      [       ENTRIES-1:0] candidate_s4;
  partners_t                      partners_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s3 <= enter_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (enter_s2) begin
      index_s3   <= write_index;
      item_s3    <= item_s2;
      allowed_s3 <= allowed_s2;
    end
    if (valid_s3) begin
      index_s4  <= index_s3;
      energy_s4 <= item_s3.single.energy;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_compare
    kgl_time_t difference;
    logic      kind_differs;

    assign difference   = item_s3.stream_time - entry_time[entry];
    assign kind_differs = DELAYED ? (entry_copy_q[entry] != item_s3.copy) : 1'b1;

    // Liveness is sampled here, before later singles land in the ring
    always_ff @(posedge clk) begin
      if (valid_s3) begin
        eligible_s4[entry] <= alive_q[entry] && (INDEX_W'(entry) != index_s3) && kind_differs &&
            allowed_s3[block_index_t'(entry_single_q[entry].block)];
        near_s4[entry] <= difference[TIME_W-1:COINC_WINDOW_W] == '0;
        offset_s4[entry] <= difference[COINC_WINDOW_W-1:0];
      end
    end

    assign candidate_s4[entry] = valid_s4 && eligible_s4[entry] && near_s4[entry] &&
        (offset_s4[entry] <= window);
  end

  always_comb begin
    if (candidate_s4 == '0) begin
      partners_s4 = '0;
    end else if ((candidate_s4 & (candidate_s4 - 1'b1)) == '0) begin
      partners_s4 = PARTNERS_ONE;
    end else begin
      partners_s4 = PARTNERS_MANY;
    end
  end

  // Highest-energy earlier partner
  logic                best_valid;
  logic [ INDEX_W-1:0] best_tag;
  logic                best_found;
  logic [ INDEX_W-1:0] best_index;
  logic [ENERGY_W-1:0] best_energy;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry_view
    assign entry_energy[entry] = entry_single_q[entry].energy;
    assign entry_seq[entry]    = {entry_wrap_q[entry], INDEX_W'(entry)};
  end

  kgl_coinc_best #(
      .ENTRIES(ENTRIES),
      .TAG_W  (INDEX_W)
  ) u_best (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid_s4),
      .in_tag    (index_s4),
      .in_mask   (candidate_s4),
      .in_energy (entry_energy),
      .in_seq    (entry_seq),
      .out_valid (best_valid),
      .out_tag   (best_tag),
      .out_found (best_found),
      .out_index (best_index),
      .out_energy(best_energy)
  );

  // Close and report
  logic                     busy_q;
  logic       [ENTRIES-1:0] remaining_q;
  logic       [INDEX_W-1:0] closing_q;
  logic                     closable;
  logic                     start_close;
  logic                     pick;
  logic       [ENTRIES-1:0] pick_after_free;
  logic       [ENTRIES-1:0] pick_pool;
  logic       [ENTRIES-1:0] pick_onehot;
  logic       [INDEX_W-1:0] pick_index;
  logic       [ENTRIES-1:0] remaining_next;
  logic                     can_free;

  logic                     valid_y;
  logic       [INDEX_W-1:0] earlier_y;
  logic       [INDEX_W-1:0] later_y;
  logic                     pass_y;
  logic                     counted_y;
  logic                     advance_y;
  logic                     free_y;
  kgl_coinc_t               record_y;
  logic                     out_skid_ready;

  assign closable = (close_ptr_q != write_ptr_q) && !time_before(
      window_progress_q, entry_time[close_index]
  );
  assign start_close = !busy_q && closable;

  // Earliest remaining partner in ring order, which starts at the free pointer
  always_comb begin
    for (int entry = 0; entry < int'(ENTRIES); entry++) begin
      pick_after_free[entry] = remaining_q[entry] && (INDEX_W'(entry) >= free_index);
    end
    pick_pool   = (pick_after_free != '0) ? pick_after_free : remaining_q;
    pick_onehot = pick_pool & (~pick_pool + 1'b1);
    pick_index  = '0;
    for (int entry = 0; entry < int'(ENTRIES); entry++) begin
      if (pick_onehot[entry]) begin
        pick_index = pick_index | INDEX_W'(entry);
      end
    end
  end

  assign free_y         = !valid_y || advance_y;
  assign pick           = busy_q && free_y;
  assign remaining_next = remaining_q & ~pick_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      remaining_q <= '0;
      closing_q   <= '0;
      close_ptr_q <= '0;
      valid_y     <= 1'b0;
    end else begin
      if (start_close) begin
        if (earlier_mask_q[close_index] == '0) begin
          close_ptr_q <= close_ptr_q + 1'b1;
        end else begin
          busy_q      <= 1'b1;
          remaining_q <= earlier_mask_q[close_index];
          closing_q   <= close_index;
        end
      end else if (pick) begin
        remaining_q <= remaining_next;
        if (remaining_next == '0) begin
          busy_q      <= 1'b0;
          close_ptr_q <= close_ptr_q + 1'b1;
        end
      end
      if (pick) begin
        valid_y <= 1'b1;
      end else if (advance_y) begin
        valid_y <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      earlier_y <= pick_index;
      later_y   <= closing_q;
    end
  end

  // Policy for the pair in evaluation
  function automatic partners_t partner_total(input partners_t first, input partners_t second);
    return ((first == PARTNERS_MANY) || (second == PARTNERS_MANY) ||
            (first == PARTNERS_ONE && second == PARTNERS_ONE)) ? PARTNERS_MANY : first | second;
  endfunction

  function automatic logic [INDEX_W-1:0] best_of(input logic [INDEX_W-1:0] entry);
    if (best_earlier_valid_q[entry] &&
        (!best_later_valid_q[entry] || best_earlier_energy_q[entry] >= best_later_energy_q[entry]))
    begin
      return best_earlier_index_q[entry];
    end
    return best_later_index_q[entry];
  endfunction

  always_comb begin
    logic               earlier_is_a;
    logic [INDEX_W-1:0] index_a;
    logic [INDEX_W-1:0] index_b;
    logic [   DT_W-1:0] difference;

    unique case (policy)
      POLICY_KILL_ALL: begin
        pass_y = (partner_total(earlier_count_q[earlier_y], later_count_q[earlier_y]) ==
                  PARTNERS_ONE) &&
            (partner_total(earlier_count_q[later_y], later_count_q[later_y]) == PARTNERS_ONE);
      end
      POLICY_HIGHEST: begin
        pass_y = (best_of(earlier_y) == later_y) && (best_of(later_y) == earlier_y);
      end
      default: begin
        pass_y = 1'b1;
      end
    endcase

    // In the delayed window A is always the copy
    earlier_is_a = DELAYED ? entry_copy_q[earlier_y] : 1'b1;
    index_a = earlier_is_a ? earlier_y : later_y;
    index_b = earlier_is_a ? later_y : earlier_y;
    difference = entry_time[index_b][DT_W-1:0] - entry_time[index_a][DT_W-1:0];

    record_y.delayed = DELAYED;
    record_y.single_a = entry_single_q[index_a];
    record_y.single_b = entry_single_q[index_b];
    record_y.time_difference = difference;

    // Only pairs whose A is owned are reported or counted, and delayed pairs
    // against the block order are neither
    counted_y = owned(entry_single_q[index_a].block) &&
        !(DELAYED && (entry_single_q[index_a].block >= entry_single_q[index_b].block));
  end

  // Gap test
  // The span of a pair runs from its earlier stream time less the window to
  // its later one plus the window. The gaps come in widened by the window, so
  // each test is two plain compares of stream times. We register the pair
  // first and the compares after, because a 54-bit compare takes most of a
  // cycle.
  logic                       valid_z;
  logic                       counted_z;
  logic                       pass_z;
  kgl_coinc_t                 record_z;
  kgl_time_t                  earlier_time_z;
  kgl_time_t                  later_time_z;
  logic                       move_z;
  logic                       free_z;

  logic                       valid_w;
  logic                       counted_w;
  logic                       pass_w;
  kgl_coinc_t                 record_w;
  logic       [GAP_SPANS-1:0] meets_w;
  logic                       withheld_w;
  logic                       report_w;
  logic                       advance_w;
  logic                       free_w;

  assign advance_y = valid_y && free_z;
  assign free_z    = !valid_z || move_z;
  assign move_z    = valid_z && free_w;
  assign free_w    = !valid_w || advance_w;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_z <= 1'b0;
      valid_w <= 1'b0;
    end else begin
      if (advance_y) begin
        valid_z <= 1'b1;
      end else if (move_z) begin
        valid_z <= 1'b0;
      end
      if (move_z) begin
        valid_w <= 1'b1;
      end else if (advance_w) begin
        valid_w <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance_y) begin
      counted_z      <= counted_y;
      pass_z         <= pass_y;
      record_z       <= record_y;
      earlier_time_z <= entry_time[earlier_y];
      later_time_z   <= entry_time[later_y];
    end
    if (move_z) begin
      counted_w <= counted_z;
      pass_w    <= pass_z;
      record_w  <= record_z;
      for (int span = 0; span < int'(GAP_SPANS); span++) begin
        meets_w[span] <= gap_enable && gaps[span].valid && !time_before(
            later_time_z, gaps[span].first) && !time_before(gaps[span].last, earlier_time_z);
      end
    end
  end

  // A withheld pair is neither reported nor killed
  assign withheld_w     = valid_w && counted_w && (meets_w != '0);
  assign report_w       = valid_w && counted_w && (meets_w == '0) && pass_w;
  assign event_killed   = valid_w && counted_w && (meets_w == '0) && !pass_w;
  assign event_withheld = withheld_w;
  assign advance_w      = valid_w && (!report_w || out_skid_ready);

  kgl_skid #(
      .WIDTH($bits(kgl_coinc_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (report_w),
      .in_ready (out_skid_ready),
      .in_data  (record_w),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_record)
  );

  // Decided progress
  // Every pair whose later stream time is at or below it has left the gap
  // test, so a gap that ends far enough below it can be forgotten.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_progress <= '0;
    end else if (!closable && !busy_q && !valid_y && !valid_z && !valid_w) begin
      decided_progress <= window_progress_q;
    end
  end

  // Free once the progress passes twice the window and every close is done
  assign can_free = (free_ptr_q != close_ptr_q) && !busy_q && !valid_y && !closable && !time_before(
      free_progress_q, entry_time[free_index]
  );

  // Ring pointers and per-block last entries
  logic         free_kind;
  block_index_t free_block;

  assign free_kind  = DELAYED ? entry_copy_q[free_index] : 1'b0;
  assign free_block = block_index_t'(entry_single_q[free_index].block);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      free_ptr_q  <= '0;
      alive_q     <= '0;
      for (int kind = 0; kind < int'(KINDS); kind++) begin
        for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
          last_valid_q[kind][block] <= 1'b0;
        end
      end
    end else begin
      if (can_free) begin
        free_ptr_q <= free_ptr_q + 1'b1;
        alive_q[free_index] <= 1'b0;
        if (last_index_q[free_kind][free_block] == free_index) begin
          last_valid_q[free_kind][free_block] <= 1'b0;
        end
      end
      if (enter_s2) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        alive_q[write_index] <= 1'b1;
        last_valid_q[kind_s2][block_index_t'(item_s2.single.block)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enter_s2) begin
      last_time_q[kind_s2][block_index_t'(item_s2.single.block)]  <= item_s2.stream_time;
      last_index_q[kind_s2][block_index_t'(item_s2.single.block)] <= write_index;
    end
  end

  // Entry contents
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic written;
    assign written = enter_s2 && (write_index == INDEX_W'(entry));

    always_ff @(posedge clk) begin
      if (written) begin
        entry_single_q[entry] <= item_s2.single;
        entry_copy_q[entry]   <= DELAYED ? item_s2.copy : 1'b0;
        entry_wrap_q[entry]   <= write_ptr_q[INDEX_W];
      end
    end

    if (DELAYED) begin : g_stream_time
      kgl_time_t stream_time_q;
      always_ff @(posedge clk) begin
        if (written) begin
          stream_time_q <= item_s2.stream_time;
        end
      end
      assign entry_time[entry] = stream_time_q;
    end else begin : g_single_time
      assign entry_time[entry] = entry_single_q[entry].time_stamp;
    end

    // Partners before the entry, written once
    always_ff @(posedge clk) begin
      if (written) begin
        earlier_mask_q[entry]  <= '0;
        earlier_count_q[entry] <= '0;
      end else if (valid_s4 && index_s4 == INDEX_W'(entry)) begin
        earlier_mask_q[entry]  <= candidate_s4;
        earlier_count_q[entry] <= partners_s4;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        best_earlier_valid_q[entry] <= 1'b0;
      end else if (written) begin
        best_earlier_valid_q[entry] <= 1'b0;
      end else if (best_valid && best_tag == INDEX_W'(entry)) begin
        best_earlier_valid_q[entry] <= best_found;
      end
    end

    always_ff @(posedge clk) begin
      if (best_valid && best_tag == INDEX_W'(entry)) begin
        best_earlier_index_q[entry]  <= best_index;
        best_earlier_energy_q[entry] <= best_energy;
      end
    end

    // Partners after the entry, one update per later single
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        later_count_q[entry]      <= '0;
        best_later_valid_q[entry] <= 1'b0;
      end else if (written) begin
        later_count_q[entry]      <= '0;
        best_later_valid_q[entry] <= 1'b0;
      end else if (candidate_s4[entry]) begin
        if (later_count_q[entry] != PARTNERS_MANY) begin
          later_count_q[entry] <= later_count_q[entry] + 1'b1;
        end
        if (!best_later_valid_q[entry] || energy_s4 > best_later_energy_q[entry]) begin
          best_later_valid_q[entry] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (candidate_s4[entry] &&
          (!best_later_valid_q[entry] || energy_s4 > best_later_energy_q[entry])) begin
        best_later_index_q[entry]  <= index_s4;
        best_later_energy_q[entry] <= energy_s4;
      end
    end
  end

  // Idle
  logic [BEST_STAGES+1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
      idle     <= 1'b1;
    end else begin
      flight_q <= {flight_q[BEST_STAGES:0], valid_s2};
      idle <= !skid_valid && !valid_s1 && !valid_s2 && !valid_s3 && !valid_s4 &&
          (flight_q == '0) && (write_ptr_q == free_ptr_q) && !valid_y && !valid_z && !valid_w &&
          !out_valid;
    end
  end

endmodule
