// Block scheduler of the snapshot class.
// A deficit round robin in rounds: every block that is not empty gets its
// quantum of 8 * weight beats at the start of a round, and the blocks whose
// deficit covers their next packet (1 + words) are served in index order from
// the last one served. A lane shows only its oldest descriptor, so a block is
// in flight from the choice of its packet until two cycles after the issuer
// has read the last word. A block in flight keeps its deficit and is passed
// over, and it holds the round open while its deficit could cover a packet.
module kgl_egress_snap_sched
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS = 16,
    localparam int unsigned INDEX_W    = $clog2(NUM_BLOCKS),
    localparam int unsigned PACKET_LENGTH_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_BLOCKS-1:0][WEIGHT_W-1:0] weight,

    // Lane descriptors
    input logic           [NUM_BLOCKS-1:0] lane_valid,
    input kgl_snap_desc_t [NUM_BLOCKS-1:0] lane_desc,

    // Last word of a block's packet read by the issuer
    input logic [NUM_BLOCKS-1:0] issue_done,

    // Next snapshot packet for the class scheduler
    output logic                                 head_valid,
    output logic           [        INDEX_W-1:0] head_block,
    output kgl_snap_desc_t                       head_desc,
    output logic           [PACKET_LENGTH_W-1:0] head_length,
    input  logic                                 head_take
);

  // A deficit never exceeds a quantum plus 32 beats, 2,072 at weight 255
  localparam int unsigned DEFICIT_W = 12;
  localparam int unsigned SNAP_WORDS_MAX = 32;
  localparam logic [DEFICIT_W-1:0] LONGEST_PACKET = DEFICIT_W'(SNAP_WORDS_MAX + 1);

  typedef struct packed {
    logic [INDEX_W-1:0]         block;
    kgl_snap_desc_t             desc;
    logic [PACKET_LENGTH_W-1:0] length;
  } choice_t;

  // Registered view of the lanes
  logic [NUM_BLOCKS-1:0]                      lane_valid_q;
  logic [NUM_BLOCKS-1:0][PACKET_LENGTH_W-1:0] lane_length_q;
  logic [NUM_BLOCKS-1:0]                      in_flight_q;
  logic [NUM_BLOCKS-1:0]                      done_delay1_q;
  logic [NUM_BLOCKS-1:0]                      done_delay2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q  <= '0;
      lane_length_q <= '0;
    end else begin
      lane_valid_q <= lane_valid;
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        lane_length_q[b] <= PACKET_LENGTH_W'(lane_desc[b].length) + 1'b1;
      end
    end
  end

  // Deficit rounds
  // The pointer is loaded from a one-hot pick of every block. Yosys would take
  // it for a state machine and walk all those inputs, so FSM extraction is off.
  (* fsm_encoding = "none" *)
  logic [   INDEX_W-1:0]                pointer_q;
  logic [NUM_BLOCKS-1:0][DEFICIT_W-1:0] deficit_q;

  logic [NUM_BLOCKS-1:0]                known_empty;
  logic [NUM_BLOCKS-1:0]                eligible;
  logic [NUM_BLOCKS-1:0][DEFICIT_W-1:0] deficit_refill;
  logic [NUM_BLOCKS-1:0][DEFICIT_W-1:0] deficit_spent;
  logic [NUM_BLOCKS-1:0]                holding;
  logic                                 pick_found;
  logic [   INDEX_W-1:0]                pick_index;
  logic                                 queue_ready;
  logic                                 send;
  logic                                 new_round;
  logic [   INDEX_W-1:0]                block;
  logic [NUM_BLOCKS-1:0]                send_block;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      logic [WEIGHT_W-1:0] block_weight;
      block_weight = (weight[b] == '0) ? WEIGHT_W'(1) : weight[b];
      deficit_refill[b] = deficit_q[b] + DEFICIT_W'({block_weight, 3'b000});
      deficit_spent[b] = deficit_q[b] - DEFICIT_W'(lane_length_q[b]);
      known_empty[b] = !lane_valid_q[b] && !in_flight_q[b];
      eligible[b]       = lane_valid_q[b] && !in_flight_q[b] &&
                          deficit_q[b] >= DEFICIT_W'(lane_length_q[b]);
      holding[b] = in_flight_q[b] && deficit_q[b] >= LONGEST_PACKET;
    end
  end

  kgl_egress_pick #(
      .N(NUM_BLOCKS)
  ) u_pick (
      .request(eligible),
      .start  (pointer_q),
      .found  (pick_found),
      .index  (pick_index)
  );

  assign block = pick_index;
  assign send = queue_ready && pick_found;

  // A round ends when a block shows a packet that its deficit does not cover.
  // A block in flight with a packet's worth of deficit waits for its next
  // descriptor instead, or a heavy block would lose a quantum to every packet.
  assign new_round = queue_ready && !pick_found && (lane_valid_q & ~in_flight_q) != '0 &&
                     holding == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (send) begin
      pointer_q <= block;
    end
  end

  // Every block that is not empty gets its quantum once per round
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit_q <= '0;
    end else begin
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        if (known_empty[b]) begin
          deficit_q[b] <= '0;
        end else if (send_block[b]) begin
          deficit_q[b] <= deficit_spent[b];
        end else if (new_round) begin
          deficit_q[b] <= deficit_refill[b];
        end
      end
    end
  end

  // Blocks in flight
  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      send_block[b] = send && block == INDEX_W'(b);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q   <= '0;
      done_delay1_q <= '0;
      done_delay2_q <= '0;
    end else begin
      done_delay1_q <= issue_done;
      done_delay2_q <= done_delay1_q;
      in_flight_q   <= (in_flight_q & ~done_delay2_q) | send_block;
    end
  end

  // Chosen packets
  choice_t       choice;
  choice_t       head;
  logic    [1:0] queue_count_unused;
  logic          queue_full_unused;
  logic          queue_empty_unused;

  assign choice.block  = block;
  assign choice.desc   = lane_desc[block];
  assign choice.length = lane_length_q[block];

  kgl_fifo #(
      .DEPTH(2),
      .WIDTH($bits(choice_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send),
      .in_ready (queue_ready),
      .in_data  (choice),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data (head),
      .count    (queue_count_unused),
      .full     (queue_full_unused),
      .empty    (queue_empty_unused)
  );

  assign head_block  = head.block;
  assign head_desc   = head.desc;
  assign head_length = head.length;

endmodule
