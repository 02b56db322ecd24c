// Assertions for kgl_skid
module kgl_skid_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic       push;
  logic       pop;
  logic [1:0] occupancy_q;
  logic       rst_n_past;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Words held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    rst_n_past <= rst_n;
  end

  // Reference queue of the two words
  logic [WIDTH-1:0] expected_q[2];

  always_ff @(posedge clk) begin
    if (pop) begin
      expected_q[0] <= expected_q[1];
    end
    if (push && (occupancy_q - 2'(pop) == 2'd0)) begin
      expected_q[0] <= in_data;
    end
    if (push && (occupancy_q - 2'(pop) == 2'd1)) begin
      expected_q[1] <= in_data;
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
  assert property (out_valid |-> out_data == expected_q[0]);

  // Two entries and full throughput
  a_no_overflow :
  assert property (occupancy_q <= 2'd2);
  a_out_valid_when_held :
  assert property (out_valid == (occupancy_q != '0));
  a_in_ready_when_room :
  assert property (rst_n_past |-> in_ready == (occupancy_q != 2'd2));
  a_full_throughput :
  assert property (out_ready |=> in_ready);

  // Reset and the first cycle after it
  a_reset_values :
  assert property (disable iff (1'b0) reset_seen && !rst_n |-> !in_ready && !out_valid);
  a_first_cycle_idle :
  assert property (reset_seen && !rst_n_past |-> !in_ready && !out_valid);

  // Known outputs
  a_known_control :
  assert property (!$isunknown({in_ready, out_valid}));
  a_known_data :
  assert property (out_valid |-> !$isunknown(out_data));

endmodule
