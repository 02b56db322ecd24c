// kgl_egress_class_sched at four blocks under free queue states
module kgl_egress_class_top
  import kgl_pkg::*;
(
    input logic                 clk,
    input logic                 frame_valid,
    input logic                 frame_taken,
    input logic                 prompt_pending,
    input logic                 prompt_urgent,
    input logic                 delayed_pending,
    input logic                 delayed_urgent,
    input logic                 singles_valid,
    input logic           [1:0] singles_block,
    input logic                 snap_valid,
    input logic           [1:0] snap_block,
    input kgl_snap_desc_t       snap_desc,
    input logic           [7:0] snap_length,
    input logic                 decision_ready
);

  localparam int unsigned NUM_BLOCKS = 4;

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

  // Quanta, fixed for the run
  logic [3:0][QUANTUM_W-1:0] quantum;

  always_ff @(posedge clk) begin
    quantum <= quantum;
  end

  // A queue is urgent only while it has a record to send
  always @(posedge clk) begin
    assume (!prompt_urgent || prompt_pending);
    assume (!delayed_urgent || delayed_pending);
  end

  logic prompt_take;
  logic delayed_take;
  logic singles_take;
  logic snap_take;
  logic decision_valid;
  kgl_packet_e decision_type;
  logic [1:0] decision_block;
  logic [7:0] decision_length;
  kgl_snap_desc_t decision_desc;

  kgl_egress_class_sched #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .quantum        (quantum),
      .frame_valid    (frame_valid),
      .frame_taken    (frame_taken),
      .prompt_pending (prompt_pending),
      .prompt_urgent  (prompt_urgent),
      .prompt_take    (prompt_take),
      .delayed_pending(delayed_pending),
      .delayed_urgent (delayed_urgent),
      .delayed_take   (delayed_take),
      .singles_valid  (singles_valid),
      .singles_block  (singles_block),
      .singles_take   (singles_take),
      .snap_valid     (snap_valid),
      .snap_block     (snap_block),
      .snap_desc      (snap_desc),
      .snap_length    (snap_length),
      .snap_take      (snap_take),
      .decision_ready (decision_ready),
      .decision_valid (decision_valid),
      .decision_type  (decision_type),
      .decision_block (decision_block),
      .decision_length(decision_length),
      .decision_desc  (decision_desc)
  );

  // A queue at its high-water mark is never passed by a lower class
  a_not_displaced :
  assert property (@(posedge clk) !rst_n || !(prompt_urgent || delayed_urgent) ||
      (!singles_take && !snap_take));

  // Decisions only with room, and one take per decision of a class that has a packet
  a_decision_room :
  assert property (@(posedge clk) !rst_n || !decision_valid || decision_ready);

  a_take_matches :
  assert property (@(posedge clk) !rst_n ||
      (prompt_take == (decision_valid && decision_type == PACKET_PROMPT)) &&
      (delayed_take == (decision_valid && decision_type == PACKET_DELAYED)) &&
      (singles_take == (decision_valid && decision_type == PACKET_SINGLE)) &&
      (snap_take == (decision_valid && decision_type == PACKET_SNAPSHOT)));

  a_take_pending :
  assert property (@(posedge clk) !rst_n || (!prompt_take || prompt_pending) &&
      (!delayed_take || delayed_pending) && (!singles_take || singles_valid) &&
      (!snap_take || snap_valid));

  a_decision_fields :
  assert property (@(posedge clk) !rst_n || !decision_valid ||
      ((decision_type == PACKET_SINGLE) ? (decision_block == singles_block) &&
      (decision_length == 8'd2) : (decision_type == PACKET_SNAPSHOT) ?
      (decision_block == snap_block) && (decision_length == snap_length) &&
      (decision_desc == snap_desc) : (decision_type == PACKET_FRAME_MARK) ?
      (decision_length == 8'(2 + 2 * NUM_BLOCKS)) : (decision_length == 8'd3)));

endmodule
