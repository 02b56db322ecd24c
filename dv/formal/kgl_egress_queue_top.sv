// kgl_egress_coinc_queue with four records under free pushes, takes and reads
module kgl_egress_queue_top
  import kgl_pkg::*;
(
    input logic clk,
    input logic in_valid,
    input logic take_request,
    input logic read_request
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TAG_W = 4;

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

  // High-water mark, fixed for the run
  logic [6:0] high_water;

  always_ff @(posedge clk) begin
    high_water <= high_water;
  end

  // Records tagged in arrival order
  logic [TAG_W-1:0] in_tag_q;
  kgl_coinc_t in_record;
  logic in_ready;
  logic push;

  always_comb begin
    in_record                  = '0;
    in_record.single_a.crystal = CRYSTAL_W'(in_tag_q);
    in_record.single_b.crystal = CRYSTAL_W'(in_tag_q);
    in_record.time_difference  = DT_W'(in_tag_q);
  end

  assign push = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tag_q <= '0;
    end else if (push) begin
      in_tag_q <= in_tag_q + 1'b1;
    end
  end

  // Scheduler and issuer models: a take needs a pending record, and a read
  // needs a taken one
  logic sched_pending;
  logic sched_urgent;
  logic sched_take;
  logic issue_read;
  logic [2:0][63:0] record_beats;
  logic [COUNT_W-1:0] held_q;
  logic [COUNT_W-1:0] unclaimed_q;
  logic [COUNT_W-1:0] taken_q;

  assign sched_take = rst_n && take_request && sched_pending;
  assign issue_read = rst_n && read_request && (taken_q != '0);

  kgl_egress_coinc_queue #(
      .DEPTH       (DEPTH),
      .PACKET_TYPE (PACKET_PROMPT),
      .HIGH_WATER_W(7)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .high_water   (high_water),
      .in_valid     (in_valid),
      .in_record    (in_record),
      .in_ready     (in_ready),
      .sched_pending(sched_pending),
      .sched_urgent (sched_urgent),
      .sched_take   (sched_take),
      .issue_read   (issue_read),
      .record_beats (record_beats)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= '0;
      unclaimed_q <= '0;
      taken_q     <= '0;
    end else begin
      held_q      <= held_q + COUNT_W'(push) - COUNT_W'(issue_read);
      unclaimed_q <= unclaimed_q + COUNT_W'(push) - COUNT_W'(sched_take);
      taken_q     <= taken_q + COUNT_W'(sched_take) - COUNT_W'(issue_read);
    end
  end

  // Records read in arrival order
  logic [TAG_W-1:0] read_tag_q;
  logic read_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_tag_q  <= '0;
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= issue_read;
      if (read_done_q) begin
        read_tag_q <= read_tag_q + 1'b1;
      end
    end
  end

  a_record_in_order :
  assert property (@(posedge clk) !rst_n || !read_done_q ||
      ((record_beats[0][63:60] == PACKET_PROMPT) && (record_beats[0][59:52] == 8'd3) &&
      (record_beats[0][27:24] == read_tag_q) && (record_beats[1][59:56] == read_tag_q) &&
      (record_beats[2][27:24] == read_tag_q)));

  // Pending and urgent follow the records held
  a_pending :
  assert property (@(posedge clk) !rst_n || (sched_pending == (unclaimed_q != '0)));

  a_urgent :
  assert property (@(posedge clk) !rst_n ||
      (sched_urgent == ((unclaimed_q != '0) && (7'(held_q) >= high_water))));

  // Ready until the queue holds DEPTH records
  a_ready :
  assert property (@(posedge clk) !running || (in_ready == (held_q != COUNT_W'(DEPTH))));

  a_within_depth :
  assert property (@(posedge clk) !rst_n || (held_q <= COUNT_W'(DEPTH)));

endmodule
