// Coincidence record queue of the egress, one per window.
// Records are kept in a 1R1W RAM in arrival order. The scheduler claims a
// record with sched_take, and the issuer reads it with issue_read at the
// header beat. The read word stays on record_beats until the next read, so
// all three beats of a packet come from one read. in_ready follows the
// occupancy, which counts a record until it has been read.
module kgl_egress_coinc_queue
  import kgl_pkg::*;
#(
    parameter  int unsigned DEPTH           = 64,
    parameter  kgl_packet_e PACKET_TYPE     = PACKET_PROMPT,
    parameter  int unsigned HIGH_WATER_W    = 7,
    localparam int unsigned COUNT_W         = $clog2(DEPTH + 1),
    localparam int unsigned PACKET_LENGTH_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [HIGH_WATER_W-1:0] high_water,

    // Records from kgl_coinc
    input  logic       in_valid,
    input  kgl_coinc_t in_record,
    output logic       in_ready,

    // Scheduler side
    output logic sched_pending,
    output logic sched_urgent,
    input  logic sched_take,

    // Issuer side
    input  logic             issue_read,
    output logic [2:0][63:0] record_beats
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);
  localparam logic [PACKET_LENGTH_W-1:0] PACKET_LENGTH = PACKET_LENGTH_W'(3);

  // Fields that reach the packet
  typedef struct packed {
    logic [RING_BLOCK_W-1:0] block_a;
    logic [RING_BLOCK_W-1:0] block_b;
    logic [DT_W-1:0]         time_difference;
    logic [CRYSTAL_W-1:0]    crystal_a;
    logic [CRYSTAL_W-1:0]    crystal_b;
    kgl_time_t               time_a;
    logic [ENERGY_W-1:0]     energy_a;
    logic [ENERGY_W-1:0]     energy_b;
    kgl_flags_t              flags_a;
    kgl_flags_t              flags_b;
  } entry_t;

  logic   [  PTR_W-1:0] write_ptr_q;
  logic   [  PTR_W-1:0] read_ptr_q;
  logic   [COUNT_W-1:0] occupancy_q;
  logic   [COUNT_W-1:0] unclaimed_q;
  logic                 in_ready_q;

  logic                 push;
  logic   [COUNT_W-1:0] occupancy_next;
  entry_t               write_entry;
  entry_t               read_entry;

  assign push = in_valid && in_ready_q;

  // The window is known from the queue
  logic delayed_unused;
  assign delayed_unused = in_record.delayed;

  always_comb begin
    occupancy_next = occupancy_q;
    if (push && !issue_read) begin
      occupancy_next = occupancy_q + 1'b1;
    end else if (!push && issue_read) begin
      occupancy_next = occupancy_q - 1'b1;
    end
  end

  // Counts and pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      occupancy_q <= '0;
      unclaimed_q <= '0;
      in_ready_q  <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (issue_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push != sched_take) begin
        unclaimed_q <= push ? unclaimed_q + 1'b1 : unclaimed_q - 1'b1;
      end
      occupancy_q <= occupancy_next;
      in_ready_q  <= occupancy_next != COUNT_FULL;
    end
  end

  // Storage
  always_comb begin
    write_entry                  = '0;
    write_entry.block_a          = in_record.single_a.block;
    write_entry.block_b          = in_record.single_b.block;
    write_entry.time_difference  = in_record.time_difference;
    write_entry.crystal_a        = in_record.single_a.crystal;
    write_entry.crystal_b        = in_record.single_b.crystal;
    write_entry.time_a           = in_record.single_a.time_stamp;
    write_entry.energy_a         = in_record.single_a.energy;
    write_entry.energy_b         = in_record.single_b.energy;
    write_entry.flags_a          = in_record.single_a.flags;
    write_entry.flags_b          = in_record.single_b.flags;
    write_entry.flags_a.reserved = 1'b0;
    write_entry.flags_b.reserved = 1'b0;
  end

  kgl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(write_ptr_q),
      .wr_data(write_entry),
      .rd_en  (issue_read),
      .rd_addr(read_ptr_q),
      .rd_data(read_entry)
  );

  // Packet beats
  always_comb begin
    record_beats = '0;
    record_beats[0][63:60] = PACKET_TYPE;
    record_beats[0][59:52] = PACKET_LENGTH;
    record_beats[0][51:46] = read_entry.block_a;
    record_beats[0][45:40] = read_entry.block_b;
    record_beats[0][39:24] = read_entry.time_difference;
    record_beats[1][63:56] = read_entry.crystal_a;
    record_beats[1][53:0] = read_entry.time_a;
    record_beats[2][63:48] = read_entry.energy_a;
    record_beats[2][47:32] = read_entry.energy_b;
    record_beats[2][31:24] = read_entry.crystal_b;
    record_beats[2][23:20] = read_entry.flags_a;
    record_beats[2][19:16] = read_entry.flags_b;
  end

  assign in_ready      = in_ready_q;
  assign sched_pending = unclaimed_q != '0;
  assign sched_urgent  = sched_pending && (HIGH_WATER_W'(occupancy_q) >= high_water);

endmodule
