// Singles-list queues of the egress.
// Every block owns eight entries of one 1R1W RAM, used as a ring. A single of
// an enabled block is written when its ring has room and dropped otherwise,
// and the drop is reported with the block. The block scheduler claims entries
// with sched_take, and the issuer reads them at the header beat of a packet.
module kgl_egress_singles_queue
  import kgl_pkg::*;
#(
    parameter  int unsigned NUM_BLOCKS      = 16,
    parameter  int unsigned QUEUE_DEPTH     = 8,
    localparam int unsigned INDEX_W         = $clog2(NUM_BLOCKS),
    localparam int unsigned SLOT_W          = $clog2(QUEUE_DEPTH),
    localparam int unsigned QUEUE_COUNT_W   = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned PACKET_LENGTH_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_BLOCKS-1:0] singles_enable,

    // Released singles, at most one per cycle
    input logic        in_valid,
    input kgl_single_t in_single,

    output logic               drop,
    output logic [BLOCK_W-1:0] drop_block,

    // Block scheduler side
    output logic [NUM_BLOCKS-1:0][QUEUE_COUNT_W-1:0] unclaimed,
    input  logic                                     sched_take,
    input  logic [   INDEX_W-1:0]                    sched_take_block,

    // Issuer side
    input  logic                     issue_read,
    input  logic [INDEX_W-1:0]       issue_read_block,
    output logic [        1:0][63:0] single_beats
);

  localparam int unsigned ADDR_W = INDEX_W + SLOT_W;
  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(QUEUE_DEPTH);
  localparam logic [PACKET_LENGTH_W-1:0] PACKET_LENGTH = PACKET_LENGTH_W'(2);

  typedef struct packed {
    kgl_time_t             time_stamp;
    logic [CRYSTAL_W-1:0]  crystal;
    logic [POSITION_W-1:0] position_x;
    logic [POSITION_W-1:0] position_y;
    kgl_flags_t            flags;
    logic [ENERGY_W-1:0]   energy;
  } entry_t;

  // Input register
  logic        in_valid_q;
  kgl_single_t in_single_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      in_single_q <= in_single;
    end
  end

  // Write or drop
  logic [   INDEX_W-1:0]                    in_block;
  logic                                     in_block_legal;
  logic                                     in_enabled;
  logic                                     in_full;
  logic                                     write;
  logic                                     drop_next;

  logic [NUM_BLOCKS-1:0][       SLOT_W-1:0] write_slot_q;
  logic [NUM_BLOCKS-1:0][       SLOT_W-1:0] read_slot_q;
  logic [NUM_BLOCKS-1:0][QUEUE_COUNT_W-1:0] occupancy_q;
  logic [NUM_BLOCKS-1:0][QUEUE_COUNT_W-1:0] unclaimed_q;

  assign in_block       = INDEX_W'(in_single_q.block);
  assign in_block_legal = 32'(in_single_q.block) < NUM_BLOCKS;
  assign in_enabled     = in_valid_q && in_block_legal && singles_enable[in_block];
  assign in_full        = occupancy_q[in_block] == QUEUE_FULL;
  assign write          = in_enabled && !in_full;
  assign drop_next      = in_enabled && in_full;

  // Per-block rings
  logic [NUM_BLOCKS-1:0] block_write;
  logic [NUM_BLOCKS-1:0] block_read;
  logic [NUM_BLOCKS-1:0] block_take;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      block_write[b] = write && (in_block == INDEX_W'(b));
      block_read[b]  = issue_read && (issue_read_block == INDEX_W'(b));
      block_take[b]  = sched_take && (sched_take_block == INDEX_W'(b));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      occupancy_q  <= '0;
      unclaimed_q  <= '0;
    end else begin
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        if (block_write[b]) begin
          write_slot_q[b] <= write_slot_q[b] + 1'b1;
        end
        if (block_read[b]) begin
          read_slot_q[b] <= read_slot_q[b] + 1'b1;
        end
        if (block_write[b] != block_read[b]) begin
          occupancy_q[b] <= block_write[b] ? occupancy_q[b] + 1'b1 : occupancy_q[b] - 1'b1;
        end
        if (block_write[b] != block_take[b]) begin
          unclaimed_q[b] <= block_write[b] ? unclaimed_q[b] + 1'b1 : unclaimed_q[b] - 1'b1;
        end
      end
    end
  end

  // Drop report
  logic               drop_q;
  logic [BLOCK_W-1:0] drop_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q       <= 1'b0;
      drop_block_q <= '0;
    end else begin
      drop_q <= drop_next;
      if (drop_next) begin
        drop_block_q <= in_single_q.block;
      end
    end
  end

  // Storage
  entry_t               write_entry;
  entry_t               read_entry;
  logic   [ ADDR_W-1:0] write_addr;
  logic   [ ADDR_W-1:0] read_addr;
  logic   [INDEX_W-1:0] read_block_q;

  always_comb begin
    write_entry                = '0;
    write_entry.time_stamp     = in_single_q.time_stamp;
    write_entry.crystal        = in_single_q.crystal;
    write_entry.position_x     = in_single_q.position_x;
    write_entry.position_y     = in_single_q.position_y;
    write_entry.flags          = in_single_q.flags;
    write_entry.flags.reserved = 1'b0;
    write_entry.energy         = in_single_q.energy;
  end

  assign write_addr = {in_block, write_slot_q[in_block]};
  assign read_addr  = {issue_read_block, read_slot_q[issue_read_block]};

  kgl_ram_1r1w #(
      .DEPTH(NUM_BLOCKS * QUEUE_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(write_addr),
      .wr_data(write_entry),
      .rd_en  (issue_read),
      .rd_addr(read_addr),
      .rd_data(read_entry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_block_q <= '0;
    end else if (issue_read) begin
      read_block_q <= issue_read_block;
    end
  end

  // Packet beats
  always_comb begin
    single_beats = '0;
    single_beats[0][63:60] = PACKET_SINGLE;
    single_beats[0][59:52] = PACKET_LENGTH;
    single_beats[0][51:47] = BLOCK_W'(read_block_q);
    single_beats[0][46:39] = read_entry.crystal;
    single_beats[0][38:33] = read_entry.position_x;
    single_beats[0][32:27] = read_entry.position_y;
    single_beats[0][26:23] = read_entry.flags;
    single_beats[0][15:0] = read_entry.energy;
    single_beats[1][53:0] = read_entry.time_stamp;
  end

  assign drop       = drop_q;
  assign drop_block = drop_block_q;
  assign unclaimed  = unclaimed_q;

endmodule
