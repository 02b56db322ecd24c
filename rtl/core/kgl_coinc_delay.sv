// Delay line and the two-way merge of originals with delayed copies.
// Each original is copied into a RAM FIFO in the cycle it leaves the merge,
// unless the line already holds 256 copies. Copies come back through a short
// prefetch FIFO with their delayed time added. A copy goes out before an
// original only when its time is earlier, and with no original waiting only
// once the progress has reached it, so the copies held at a write are exactly
// those at or after the original's time.
module kgl_coinc_delay
  import kgl_pkg::*;
#(
    parameter int unsigned LOCAL_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic      enable,
    input kgl_time_t delay_time,
    input logic      position,

    // Originals in merged order
    input  logic             in_valid,
    output logic             in_ready,
    input  kgl_ring_single_t in_single,
    input  kgl_time_t        in_progress,

    // Originals and copies in merged order
    output logic             out_valid,
    input  logic             out_ready,
    output kgl_ring_single_t out_single,
    output logic             out_copy,
    output kgl_time_t        out_time,
    output kgl_time_t        out_progress,

    output logic event_drop,
    output logic idle
);

  localparam int unsigned LINE_DEPTH = 256;
  localparam int unsigned LINE_ADDR_W = $clog2(LINE_DEPTH);
  localparam int unsigned LINE_COUNT_W = LINE_ADDR_W + 1;
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int unsigned HEAD_LIMIT = 3;

  typedef struct packed {
    kgl_ring_single_t single;
    kgl_time_t delayed_time;
  } copy_t;

  // Originals
  logic             original_valid;
  kgl_ring_single_t original;
  logic             original_take;

  kgl_skid #(
      .WIDTH($bits(kgl_ring_single_t))
  ) u_original_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_single),
      .out_valid(original_valid),
      .out_ready(original_take),
      .out_data (original)
  );

  // Delay line RAM
  logic             [ LINE_ADDR_W-1:0] write_addr_q;
  logic             [ LINE_ADDR_W-1:0] read_addr_q;
  logic             [LINE_COUNT_W-1:0] held_q;
  logic             [LINE_COUNT_W-1:0] unread_q;
  logic                                line_copy;
  logic                                line_write_q;
  kgl_ring_single_t                    line_write_data_q;
  logic                                line_read;
  logic                                read_landing_q;
  kgl_ring_single_t                    line_data;
  logic                                copy_take;

  assign line_copy = original_take && enable && (held_q != LINE_COUNT_W'(LINE_DEPTH));
  // Every single is copied, but only the chip that owns it counts its drop
  assign event_drop = original_take && enable && (held_q == LINE_COUNT_W'(LINE_DEPTH)) &&
      ((32'(original.block) >= LOCAL_BLOCKS) == position);

  kgl_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH($bits(kgl_ring_single_t))
  ) u_line (
      .clk    (clk),
      .wr_en  (line_write_q),
      .wr_addr(write_addr_q),
      .wr_data(line_write_data_q),
      .rd_en  (line_read),
      .rd_addr(read_addr_q),
      .rd_data(line_data)
  );

  // Prefetch of the oldest copies
  copy_t                    head_in;
  copy_t                    head;
  logic                     head_valid;
  logic                     head_in_ready_unused;
  logic                     head_full_unused;
  logic                     head_empty_unused;
  logic  [HEAD_COUNT_W-1:0] head_count;

  assign line_read = (unread_q != '0) &&
      ((head_count + HEAD_COUNT_W'(read_landing_q)) < HEAD_COUNT_W'(HEAD_LIMIT));

  assign head_in.single = line_data;
  assign head_in.delayed_time = line_data.time_stamp + delay_time;

  kgl_fifo #(
      .DEPTH(HEAD_DEPTH),
      .WIDTH($bits(copy_t))
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_landing_q),
      .in_ready (head_in_ready_unused),
      .in_data  (head_in),
      .out_valid(head_valid),
      .out_ready(copy_take),
      .out_data (head),
      .count    (head_count),
      .full     (head_full_unused),
      .empty    (head_empty_unused)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q   <= '0;
      read_addr_q    <= '0;
      held_q         <= '0;
      unread_q       <= '0;
      read_landing_q <= 1'b0;
      line_write_q   <= 1'b0;
    end else begin
      read_landing_q <= line_read;
      line_write_q   <= line_copy;
      if (line_write_q) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (line_read) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      held_q   <= held_q + LINE_COUNT_W'(line_copy) - LINE_COUNT_W'(copy_take);
      unread_q <= unread_q + LINE_COUNT_W'(line_write_q) - LINE_COUNT_W'(line_read);
    end
  end

  // The copy decision waits on the merge, so the write is registered and
  // lands a cycle later. The copy counts as held at once and as unread only
  // once it has landed. The data follows every waiting original, which keeps
  // the decision off the enable of 88 flops.
  always_ff @(posedge clk) begin
    if (original_valid) begin
      line_write_data_q <= original;
    end
  end

  // Two-way merge, the original first on equal times
  logic copy_first;
  logic copy_due;
  logic copy_hidden;
  logic send_copy;
  logic send_original;

  assign copy_first    = time_before(head.delayed_time, original.time_stamp);
  assign copy_due      = !time_before(in_progress, head.delayed_time);
  // held_q counts a copy whose write has not landed yet, so no original
  // overtakes a copy that the prefetch cannot show
  assign copy_hidden   = !head_valid && (held_q != '0);
  assign send_copy     = head_valid && (original_valid ? copy_first : copy_due);
  assign send_original = original_valid && !send_copy && !copy_hidden;

  assign out_valid     = send_copy || send_original;
  assign out_single    = send_copy ? head.single : original;
  assign out_copy      = send_copy;
  assign out_time      = send_copy ? head.delayed_time : original.time_stamp;
  assign copy_take     = send_copy && out_ready;
  assign original_take = send_original && out_ready;

  // Progress of the merged stream
  // Waiting originals bound it by their own time, and with none waiting the
  // input progress does. A copy in the prefetch bounds it too, and a copy
  // still in the RAM read holds it.
  logic      bound_hold_s1;
  kgl_time_t bound_s1;
  logic      copy_bound_valid_s1;
  kgl_time_t copy_bound_s1;
  logic      hold_s2;
  logic      copy_lower_s2;
  kgl_time_t bound_s2;
  kgl_time_t copy_bound_s2;
  kgl_time_t progress_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_hold_s1       <= 1'b1;
      copy_bound_valid_s1 <= 1'b0;
      hold_s2             <= 1'b1;
      copy_lower_s2       <= 1'b0;
      progress_q          <= '0;
    end else begin
      bound_hold_s1       <= copy_hidden;
      copy_bound_valid_s1 <= head_valid;
      hold_s2             <= bound_hold_s1;
      copy_lower_s2       <= copy_bound_valid_s1 && !time_before(bound_s1, copy_bound_s1);
      if (!hold_s2) begin
        progress_q <= copy_lower_s2 ? copy_bound_s2 - 1'b1 : bound_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    bound_s1      <= original_valid ? original.time_stamp - 1'b1 : in_progress;
    copy_bound_s1 <= head.delayed_time;
    bound_s2      <= bound_s1;
    copy_bound_s2 <= copy_bound_s1;
  end

  assign out_progress = progress_q;

  // Idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      idle <= !original_valid && (held_q == '0) && !read_landing_q;
    end
  end

endmodule
