// Class scheduler of the egress.
// It decides one packet per cycle while the issuer has room for a decision.
// A pending frame mark goes first, then a coincidence queue at or above its
// high-water mark, and otherwise a deficit round robin over the prompt,
// delayed, singles-list and snapshot classes. A visit takes one cycle to add
// the quantum and then sends one packet per cycle while the deficit lasts.
module kgl_egress_class_sched
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS = 16,
    localparam int unsigned INDEX_W    = $clog2(NUM_BLOCKS),
    localparam int unsigned PACKET_LENGTH_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [3:0][QUANTUM_W-1:0] quantum,

    // Frame marks
    input logic frame_valid,
    input logic frame_taken,

    // Coincidence queues
    input  logic prompt_pending,
    input  logic prompt_urgent,
    output logic prompt_take,
    input  logic delayed_pending,
    input  logic delayed_urgent,
    output logic delayed_take,

    // Block schedulers
    input  logic                                 singles_valid,
    input  logic           [        INDEX_W-1:0] singles_block,
    output logic                                 singles_take,
    input  logic                                 snap_valid,
    input  logic           [        INDEX_W-1:0] snap_block,
    input  kgl_snap_desc_t                       snap_desc,
    input  logic           [PACKET_LENGTH_W-1:0] snap_length,
    output logic                                 snap_take,

    // Decisions to the issuer
    input  logic                                 decision_ready,
    output logic                                 decision_valid,
    output kgl_packet_e                          decision_type,
    output logic           [        INDEX_W-1:0] decision_block,
    output logic           [PACKET_LENGTH_W-1:0] decision_length,
    output kgl_snap_desc_t                       decision_desc
);

  localparam int unsigned CLASSES = 4;
  localparam int unsigned DEFICIT_W = QUANTUM_W + 1;
  localparam logic [PACKET_LENGTH_W-1:0] SINGLE_LENGTH = PACKET_LENGTH_W'(2);
  localparam logic [PACKET_LENGTH_W-1:0] COINC_LENGTH = PACKET_LENGTH_W'(3);
  localparam logic [PACKET_LENGTH_W-1:0] FRAME_LENGTH = PACKET_LENGTH_W'(2 + 2 * NUM_BLOCKS);

  // Class heads
  logic [CLASSES-1:0]                      class_ready;
  logic [CLASSES-1:0][PACKET_LENGTH_W-1:0] class_length;
  logic [CLASSES-1:0][PACKET_LENGTH_W-1:0] class_keep;

  assign class_ready[CLASS_PROMPT] = prompt_pending;
  assign class_ready[CLASS_DELAYED] = delayed_pending;
  assign class_ready[CLASS_SINGLES] = singles_valid;
  assign class_ready[CLASS_SNAPSHOT] = snap_valid;

  assign class_length[CLASS_PROMPT] = COINC_LENGTH;
  assign class_length[CLASS_DELAYED] = COINC_LENGTH;
  assign class_length[CLASS_SINGLES] = SINGLE_LENGTH;
  assign class_length[CLASS_SNAPSHOT] = snap_length;

  // A visit goes on after a packet only if the rest covers the shortest packet
  assign class_keep[CLASS_PROMPT] = PACKET_LENGTH_W'(2 * COINC_LENGTH);
  assign class_keep[CLASS_DELAYED] = PACKET_LENGTH_W'(2 * COINC_LENGTH);
  assign class_keep[CLASS_SINGLES] = PACKET_LENGTH_W'(2 * SINGLE_LENGTH);
  assign class_keep[CLASS_SNAPSHOT] = snap_length + PACKET_LENGTH_W'(2);

  // Frame mark in progress
  logic frame_busy_q;
  logic frame_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_busy_q <= 1'b0;
    end else if (frame_send) begin
      frame_busy_q <= 1'b1;
    end else if (frame_taken) begin
      frame_busy_q <= 1'b0;
    end
  end

  assign frame_send = decision_ready && frame_valid && !frame_busy_q;

  // High-water precedence, alternating when both queues are above the mark
  logic urgent_turn_q;
  logic urgent_send;
  logic urgent_delayed;

  assign urgent_send = decision_ready && !frame_send && (prompt_urgent || delayed_urgent);
  assign urgent_delayed = delayed_urgent && (!prompt_urgent || urgent_turn_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_turn_q <= 1'b0;
    end else if (urgent_send) begin
      urgent_turn_q <= !urgent_delayed;
    end
  end

  // Deficit round robin
  kgl_class_e                                class_q;
  logic                                      visiting_q;
  logic       [DEFICIT_W-1:0]                deficit_q;
  logic       [  CLASSES-1:0][DEFICIT_W-1:0] saved_deficit_q;

  logic                                      round_step;
  logic                                      pick_found;
  logic       [          1:0]                pick_index;
  logic       [  CLASSES-1:0]                skipped;
  logic       [QUANTUM_W-1:0]                pick_quantum;
  logic       [DEFICIT_W-1:0]                length;
  logic       [DEFICIT_W-1:0]                keep;
  logic                                      found_empty;
  logic                                      round_send;
  logic                                      stay;
  logic                                      leave;
  logic       [DEFICIT_W-1:0]                rest;

  assign round_step = decision_ready && !frame_send && !urgent_send;

  kgl_egress_pick #(
      .N(CLASSES)
  ) u_pick (
      .request(class_ready),
      .start  (class_q),
      .found  (pick_found),
      .index  (pick_index)
  );

  // Classes passed over on the way to the pick are found empty
  always_comb begin
    for (int c = 0; c < int'(CLASSES); c++) begin
      logic [1:0] offset;
      logic [1:0] pick_offset;
      offset = 2'(c) - class_q;
      pick_offset = pick_index - class_q;
      skipped[c] = !pick_found || offset < pick_offset;
    end
  end

  // A quantum of 0 counts as 1 so that a class is never stuck
  assign pick_quantum = (quantum[pick_index] == '0) ? QUANTUM_W'(1) : quantum[pick_index];

  assign length       = DEFICIT_W'(class_length[class_q]);
  assign keep         = DEFICIT_W'(class_keep[class_q]);
  assign rest         = deficit_q - length;
  assign found_empty  = visiting_q && !class_ready[class_q];
  assign round_send   = round_step && visiting_q && class_ready[class_q] && deficit_q >= length;
  assign stay         = deficit_q >= keep;
  assign leave        = round_step && visiting_q && !(round_send && stay);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_q    <= CLASS_PROMPT;
      visiting_q <= 1'b0;
      deficit_q  <= '0;
    end else if (round_step) begin
      if (!visiting_q) begin
        if (pick_found) begin
          class_q    <= kgl_class_e'(pick_index);
          visiting_q <= 1'b1;
          deficit_q  <= saved_deficit_q[pick_index] + DEFICIT_W'(pick_quantum);
        end
      end else if (round_send && stay) begin
        deficit_q <= rest;
      end else if (leave) begin
        class_q    <= kgl_class_e'(class_q + 1'b1);
        visiting_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saved_deficit_q <= '0;
    end else if (round_step) begin
      for (int c = 0; c < int'(CLASSES); c++) begin
        if (!visiting_q && skipped[c]) begin
          saved_deficit_q[c] <= '0;
        end else if (leave && class_q == kgl_class_e'(c)) begin
          saved_deficit_q[c] <= found_empty ? '0 : round_send ? rest : deficit_q;
        end
      end
    end
  end

  // Decision
  logic send_prompt;
  logic send_delayed;
  logic send_singles;
  logic send_snap;

  assign send_prompt = (urgent_send && !urgent_delayed) || (round_send && class_q == CLASS_PROMPT);
  assign send_delayed = (urgent_send && urgent_delayed) || (round_send && class_q == CLASS_DELAYED);
  assign send_singles = round_send && class_q == CLASS_SINGLES;
  assign send_snap = round_send && class_q == CLASS_SNAPSHOT;

  always_comb begin
    decision_valid  = frame_send || urgent_send || round_send;
    decision_type   = PACKET_FRAME_MARK;
    decision_block  = '0;
    decision_length = FRAME_LENGTH;
    decision_desc   = snap_desc;
    if (send_prompt) begin
      decision_type   = PACKET_PROMPT;
      decision_length = COINC_LENGTH;
    end else if (send_delayed) begin
      decision_type   = PACKET_DELAYED;
      decision_length = COINC_LENGTH;
    end else if (send_singles) begin
      decision_type   = PACKET_SINGLE;
      decision_block  = singles_block;
      decision_length = SINGLE_LENGTH;
    end else if (send_snap) begin
      decision_type   = PACKET_SNAPSHOT;
      decision_block  = snap_block;
      decision_length = snap_length;
    end
  end

  assign prompt_take  = send_prompt;
  assign delayed_take = send_delayed;
  assign singles_take = send_singles;
  assign snap_take    = send_snap;

endmodule
