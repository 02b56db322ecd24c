// kgl_fifo, or kgl_skid when SKID is set, against a reference queue
module kgl_queue_order_top #(
    parameter  bit          SKID    = 1'b0,
    parameter  int unsigned DEPTH   = 2,
    parameter  int unsigned WIDTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready
);

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

  logic                          in_ready;
  logic                          out_valid;
  logic [  WIDTH-1:0]            out_data;
  logic [COUNT_W-1:0]            count;
  logic                          full;
  logic                          empty;
  logic                          stored_match;

  // Reference queue, entry 0 is the oldest word
  logic                          push;
  logic                          pop;
  logic [  DEPTH-1:0][WIDTH-1:0] expected_q;
  logic [COUNT_W-1:0]            expected_count_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_count_q <= '0;
    end else begin
      expected_count_q <= expected_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < int'(DEPTH); i++) begin
      if (pop) begin
        expected_q[i] <= (i + 1 < int'(DEPTH)) ? expected_q[(i+1)%DEPTH] : in_data;
      end
      if (push && (int'(expected_count_q) - int'(pop) == i)) begin
        expected_q[i] <= in_data;
      end
    end
  end

  if (SKID) begin : g_skid

    kgl_skid #(
        .WIDTH(WIDTH)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );

    assign count = expected_count_q;
    assign full = expected_count_q == COUNT_W'(DEPTH);
    assign empty = expected_count_q == '0;

    // The skid register holds the second word
    assign stored_match = (u_skid.skid_valid_q == (expected_count_q == COUNT_W'(2))) &&
        (!u_skid.skid_valid_q || (u_skid.skid_data_q == expected_q[1]));

  end else begin : g_fifo

    kgl_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count),
        .full     (full),
        .empty    (empty)
    );

    // Pointers and storage agree with the reference queue
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    always_comb begin
      stored_match = (int'(u_fifo.rd_ptr_q) < int'(DEPTH)) &&
          (u_fifo.wr_ptr_q == PTR_W'((int'(u_fifo.rd_ptr_q) + int'(count)) % DEPTH));
      for (int i = 0; i < int'(DEPTH); i++) begin
        if (i < int'(count)) begin
          stored_match = stored_match &&
              (u_fifo.mem_q[(int'(u_fifo.rd_ptr_q) + i) % DEPTH] == expected_q[i]);
        end
      end
    end

  end

  // Words leave in order, none lost or repeated
  a_head_in_order :
  assert property (@(posedge clk) !rst_n || !out_valid || (out_data == expected_q[0]));

  // Occupancy and flags
  a_count :
  assert property (@(posedge clk) !rst_n || (count == expected_count_q) &&
      (int'(count) <= int'(DEPTH)));

  a_flags :
  assert property (@(posedge clk) !rst_n || ((full == (count == COUNT_W'(DEPTH))) &&
      (empty == (count == '0)) && (out_valid == !empty)));

  a_ready :
  assert property (@(posedge clk) !running || (in_ready == !full));

  a_idle_after_reset :
  assert property (@(posedge clk) running || (!in_ready && !out_valid));

  // Internal state, so that induction closes
  a_stored :
  assert property (@(posedge clk) !rst_n || stored_match);

endmodule
