// Frame mark source for the egress.
// The mark shown to the egress stays unchanged until the egress reports it
// taken after its last counter word, because the egress reads the number,
// time and words while it sends. A boundary in that time is queued as the next
// mark, and further boundaries are merged into the queued one.
module kgl_ctrl_frame
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic time_frame_boundary,
    input kgl_count_t time_frame_count,
    input logic [31:0] time_frame_number,
    input logic [NUM_BLOCKS-1:0][31:0] counters_frame_accepted,
    input logic [NUM_BLOCKS-1:0][31:0] counters_frame_pileup,
    input logic [NUM_BLOCKS-1:0][31:0] counters_frame_loss,
    input logic [NUM_BLOCKS-1:0][31:0] counters_frame_dead_time,

    output logic ctrl_egress_frame_valid,
    output logic [31:0] ctrl_egress_frame_number,
    output kgl_count_t ctrl_egress_frame_time,
    input logic egress_ctrl_frame_taken,
    input logic egress_ctrl_frame_read,
    input logic [BLOCK_W:0] egress_ctrl_frame_word,
    output logic [63:0] ctrl_egress_frame_data
);

  typedef struct packed {
    logic [31:0] dead_time;
    logic [31:0] loss;
    logic [31:0] pileup;
    logic [31:0] accepted;
  } frame_counts_t;

  typedef struct packed {
    logic [31:0] number;
    kgl_count_t  boundary_time;
  } frame_header_t;

  frame_header_t boundary_header;
  frame_counts_t [NUM_BLOCKS-1:0] boundary_counts;

  logic current_valid_q;
  frame_header_t current_header_q;
  frame_counts_t [NUM_BLOCKS-1:0] current_counts_q;
  logic next_valid_q;
  frame_header_t next_header_q;
  frame_counts_t [NUM_BLOCKS-1:0] next_counts_q;

  logic take;
  logic load_current_from_boundary;
  logic load_current_from_next;
  logic load_next;
  logic [BLOCK_W-1:0] read_block;
  logic [63:0] read_word;
  logic [63:0] data_q;

  assign boundary_header = '{number: time_frame_number, boundary_time: time_frame_count};

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_boundary
    assign boundary_counts[block] = '{
            dead_time: counters_frame_dead_time[block],
            loss: counters_frame_loss[block],
            pileup: counters_frame_pileup[block],
            accepted: counters_frame_accepted[block]
        };
  end

  // Mark slots
  assign take = current_valid_q && egress_ctrl_frame_taken;
  assign load_current_from_next = take && next_valid_q;
  assign load_current_from_boundary = time_frame_boundary &&
      (!current_valid_q || (take && !next_valid_q));
  assign load_next = time_frame_boundary && !load_current_from_boundary;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      if (load_current_from_boundary || load_current_from_next) begin
        current_valid_q <= 1'b1;
      end else if (take) begin
        current_valid_q <= 1'b0;
      end
      if (load_next) begin
        next_valid_q <= 1'b1;
      end else if (load_current_from_next) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_header_q <= '0;
      current_counts_q <= '0;
    end else if (load_current_from_boundary) begin
      current_header_q <= boundary_header;
      current_counts_q <= boundary_counts;
    end else if (load_current_from_next) begin
      current_header_q <= next_header_q;
      current_counts_q <= next_counts_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_header_q <= '0;
      next_counts_q <= '0;
    end else if (load_next) begin
      next_header_q <= boundary_header;
      next_counts_q <= boundary_counts;
    end
  end

  // Word reads, one cycle latency
  assign read_block = egress_ctrl_frame_word[BLOCK_W:1];

  always_comb begin
    read_word = '0;
    for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
      if (read_block == BLOCK_W'(block)) begin
        read_word = egress_ctrl_frame_word[0] ?
            {current_counts_q[block].dead_time, current_counts_q[block].loss} :
            {current_counts_q[block].pileup, current_counts_q[block].accepted};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
    end else if (egress_ctrl_frame_read) begin
      data_q <= read_word;
    end
  end

  assign ctrl_egress_frame_valid  = current_valid_q;
  assign ctrl_egress_frame_number = current_header_q.number;
  assign ctrl_egress_frame_time   = current_header_q.boundary_time;
  assign ctrl_egress_frame_data   = data_q;

endmodule
