// Assertions for kgl_fifo
module kgl_fifo_chk #(
    parameter  int unsigned DEPTH   = 4,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic               full,
    input logic               empty
);

  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_next;
  logic               rst_n_past;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = count + COUNT_W'(push) - COUNT_W'(pop);

  always_ff @(posedge clk) begin
    rst_n_past <= rst_n;
  end

  // Reference queue
  localparam int unsigned REF_PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [    WIDTH-1:0] expected_q    [DEPTH];
  logic [REF_PTR_W-1:0] expected_wr_q;
  logic [REF_PTR_W-1:0] expected_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_wr_q <= '0;
      expected_rd_q <= '0;
    end else begin
      if (push) begin
        expected_wr_q <= (int'(expected_wr_q) == int'(DEPTH) - 1) ? '0 : expected_wr_q + 1'b1;
      end
      if (pop) begin
        expected_rd_q <= (int'(expected_rd_q) == int'(DEPTH) - 1) ? '0 : expected_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && push) begin
      expected_q[expected_wr_q] <= in_data;
    end
  end

  // Under a random initial state the synchronized reset can start low with no
  // falling edge, so reset values are only checked once a reset edge was seen
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshakes
  a_in_valid_held :
  assert property (in_valid && !in_ready |=> in_valid);
  a_in_data_stable :
  assert property (in_valid && !in_ready |=> $stable(in_data));
  a_out_valid_held :
  assert property (out_valid && !out_ready |=> out_valid);
  a_out_data_stable :
  assert property (out_valid && !out_ready |=> $stable(out_data));

  // Words leave in order, none lost or repeated
  a_data_in_order :
  assert property (out_valid |-> out_data == expected_q[expected_rd_q]);

  // Occupancy
  a_no_overflow :
  assert property (push |-> count != COUNT_FULL);
  a_no_underflow :
  assert property (pop |-> count != '0);
  a_count_range :
  assert property (int'(count) <= int'(DEPTH));
  a_count_step :
  assert property (1'b1 |=> count == $past(count_next));
  a_full_flag :
  assert property (full == (count == COUNT_FULL));
  a_empty_flag :
  assert property (empty == (count == '0));
  a_out_valid_flag :
  assert property (out_valid == !empty);
  a_in_ready_flag :
  assert property (rst_n_past |-> in_ready == !full);

  // Reset and the first cycle after it
  a_reset_values :
  assert property (disable iff (1'b0)
      reset_seen && !rst_n |-> count == '0 && empty && !full && !in_ready && !out_valid);
  a_first_cycle_idle :
  assert property (reset_seen && !rst_n_past |-> !in_ready && !out_valid);

  // Known outputs
  a_known_control :
  assert property (!$isunknown({in_ready, out_valid, count, full, empty}));
  a_known_data :
  assert property (out_valid |-> !$isunknown(out_data));

endmodule
