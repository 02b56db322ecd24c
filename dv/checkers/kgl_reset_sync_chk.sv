// Assertions for kgl_reset_sync
module kgl_reset_sync_chk #(
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  localparam int unsigned EDGE_W = $clog2(STAGES + 1);

  logic [EDGE_W-1:0] edges_q;

  // Rising edges seen since rst_n was released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_q <= '0;
    end else if (edges_q != EDGE_W'(STAGES)) begin
      edges_q <= edges_q + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  a_assert_async :
  assert property (!rst_n |-> !rst_sync_n);
  a_release_edge :
  assert property (rst_sync_n == (edges_q == EDGE_W'(STAGES)));
  a_known :
  assert property (!$isunknown(rst_sync_n));

endmodule
