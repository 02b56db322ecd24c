// A few singles of four blocks in merged order, with a progress that trails them
module kgl_formal_stream
  import kgl_pkg::*;
#(
    parameter  int unsigned SINGLES   = 4,
    parameter  int unsigned STEP      = 16,
    parameter  int unsigned BLOCK_GAP = 64,
    // With a delay, copies of the singles at their time plus the delay are
    // merged in, the original first on equal times
    parameter  int unsigned DELAY     = 0,
    localparam int unsigned SEQ_W     = $clog2(SINGLES + 1),
    localparam int unsigned STEPS_W   = $clog2(SINGLES * 4),
    localparam int unsigned PLACE_W   = $clog2(2 * SINGLES + 1)
) (
    input logic clk,
    input logic rst_n,

    // Free choices of the solver
    input logic       single_offer,
    input logic       copy_offer,
    input logic [1:0] single_block,
    input logic [1:0] single_step,
    input logic [1:0] single_energy,
    input logic [1:0] progress_step,

    // Towards the unit
    output logic        out_valid,
    input  logic        out_ready,
    output kgl_single_t out_single,
    output logic        out_copy,
    output kgl_time_t   out_time,
    output kgl_time_t   progress,
    output logic        accepted,

    // Every single offered so far, by its number. A single's time is
    // 64 + STEP x its step count, and a place is the position of the single
    // or its copy in the stream.
    output logic [SINGLES-1:0]              taken,
    output logic [SINGLES-1:0]              copy_taken,
    output logic [SINGLES-1:0][STEPS_W-1:0] steps,
    output logic [SINGLES-1:0][        1:0] blocks,
    output logic [SINGLES-1:0][        1:0] energies,
    output logic [SINGLES-1:0][PLACE_W-1:0] places,
    output logic [SINGLES-1:0][PLACE_W-1:0] copy_places
);

  localparam kgl_time_t FIRST_TIME = kgl_time_t'(64);

  // Stream state
  logic        [  SEQ_W-1:0]              seq_q;
  logic        [  SEQ_W-1:0]              copy_seq_q;
  logic        [PLACE_W-1:0]              place_q;
  logic                                   pending_q;
  kgl_single_t                            pending_single_q;
  logic                                   pending_copy_q;
  kgl_time_t                              pending_time_q;
  logic        [STEPS_W-1:0]              last_steps_q;
  logic                                   last_valid_q;
  kgl_time_t                              last_time_q;
  logic                                   last_copy_q;
  logic        [        1:0]              last_block_q;
  logic        [        3:0]              block_seen_q;
  logic        [        3:0][STEPS_W-1:0] block_steps_q;
  kgl_time_t                              progress_q;
  logic        [SINGLES-1:0]              taken_q;
  logic        [SINGLES-1:0]              copy_taken_q;
  logic        [SINGLES-1:0][STEPS_W-1:0] steps_q;
  logic        [SINGLES-1:0][        1:0] blocks_q;
  logic        [SINGLES-1:0][        1:0] energies_q;
  logic        [SINGLES-1:0][PLACE_W-1:0] places_q;
  logic        [SINGLES-1:0][PLACE_W-1:0] copy_places_q;

  // Next original, and the oldest single whose copy is still to come
  logic        [STEPS_W-1:0]              next_steps;
  kgl_single_t                            next_single;
  logic                                   copy_owed;
  kgl_single_t                            copy_single;
  kgl_time_t                              copy_time;

  assign next_steps = last_steps_q + STEPS_W'(single_step);
  assign copy_owed  = (DELAY != 0) && (copy_seq_q != seq_q);

  always_comb begin
    next_single            = '0;
    next_single.time_stamp = FIRST_TIME + kgl_time_t'(STEP) * kgl_time_t'(next_steps);
    next_single.block      = BLOCK_W'(single_block);
    next_single.crystal    = CRYSTAL_W'(seq_q);
    next_single.energy     = ENERGY_W'(single_energy);

    copy_single            = '0;
    copy_single.time_stamp = FIRST_TIME + kgl_time_t'(STEP) * kgl_time_t'(steps_q[copy_seq_q]);
    copy_single.block      = BLOCK_W'(blocks_q[copy_seq_q]);
    copy_single.crystal    = CRYSTAL_W'(copy_seq_q);
    copy_single.energy     = ENERGY_W'(energies_q[copy_seq_q]);
  end

  assign copy_time = copy_single.time_stamp + kgl_time_t'(DELAY);

  // Progress stays below the waiting item and every item still to come
  logic      pending_hold;
  logic      progress_move;
  kgl_time_t progress_next;
  kgl_time_t progress_new;

  assign accepted = pending_q && out_ready;
  assign pending_hold = pending_q && !accepted;
  assign progress_next = progress_q + kgl_time_t'(2 * STEP) * kgl_time_t'(progress_step);
  assign progress_move = (!pending_hold || time_before(
      progress_next, pending_time_q
  )) && (!copy_owed || time_before(
      progress_next, copy_time
  ));
  assign progress_new = progress_move ? progress_next : progress_q;

  // Items come in order of time, then originals before copies, then block.
  // A block's singles stay more than twice the window apart, so no window
  // overflow occurs.
  logic        send_copy;
  kgl_single_t item_single;
  kgl_time_t   item_time;
  logic        item_after_last;
  logic        block_clear;
  logic        original_legal;
  logic        offer_legal;

  assign send_copy = copy_offer && copy_owed;
  assign item_single = send_copy ? copy_single : next_single;
  assign item_time = send_copy ? copy_time : next_single.time_stamp;
  assign item_after_last = !last_valid_q || time_before(
      last_time_q, item_time
  ) || ((item_time == last_time_q) &&
        ((send_copy && !last_copy_q) ||
         ((send_copy == last_copy_q) && (item_single.block > BLOCK_W'(last_block_q)))));
  assign block_clear = !block_seen_q[single_block] ||
      (int'(next_steps - block_steps_q[single_block]) * int'(STEP) > int'(BLOCK_GAP));
  assign original_legal = (int'(seq_q) < int'(SINGLES)) && block_clear &&
      (!copy_owed || !time_before(
      copy_time, next_single.time_stamp
  ));
  assign offer_legal = !pending_hold && item_after_last && time_before(
      progress_new, item_time
  ) && (send_copy || (single_offer && original_legal));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= 1'b0;
      seq_q        <= '0;
      copy_seq_q   <= '0;
      place_q      <= '0;
      last_steps_q <= '0;
      last_valid_q <= 1'b0;
      block_seen_q <= '0;
      progress_q   <= '0;
      taken_q      <= '0;
      copy_taken_q <= '0;
    end else begin
      progress_q <= progress_new;
      if (accepted && pending_copy_q) begin
        copy_taken_q[pending_single_q.crystal[SEQ_W-1:0]] <= 1'b1;
      end else if (accepted) begin
        taken_q[pending_single_q.crystal[SEQ_W-1:0]] <= 1'b1;
      end
      if (offer_legal) begin
        pending_q    <= 1'b1;
        place_q      <= place_q + 1'b1;
        last_valid_q <= 1'b1;
        if (send_copy) begin
          copy_seq_q <= copy_seq_q + 1'b1;
        end else begin
          seq_q                      <= seq_q + 1'b1;
          last_steps_q               <= next_steps;
          block_seen_q[single_block] <= 1'b1;
        end
      end else if (accepted) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (offer_legal) begin
      pending_single_q <= item_single;
      pending_copy_q   <= send_copy;
      pending_time_q   <= item_time;
      last_time_q      <= item_time;
      last_copy_q      <= send_copy;
      last_block_q     <= item_single.block[1:0];
      if (send_copy) begin
        copy_places_q[copy_seq_q] <= place_q;
      end else begin
        block_steps_q[single_block] <= next_steps;
        steps_q[seq_q]              <= next_steps;
        blocks_q[seq_q]             <= single_block;
        energies_q[seq_q]           <= single_energy;
        places_q[seq_q]             <= place_q;
      end
    end
  end

  assign out_valid   = pending_q;
  assign out_single  = pending_single_q;
  assign out_copy    = pending_copy_q;
  assign out_time    = pending_time_q;
  assign progress    = progress_q;
  assign taken       = taken_q;
  assign copy_taken  = copy_taken_q;
  assign steps       = steps_q;
  assign blocks      = blocks_q;
  assign energies    = energies_q;
  assign places      = places_q;
  assign copy_places = copy_places_q;

endmodule
