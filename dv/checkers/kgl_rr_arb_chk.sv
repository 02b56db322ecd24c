// Assertions for kgl_rr_arb
module kgl_rr_arb_chk #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] request,
    input logic [      N-1:0] grant,
    input logic [INDEX_W-1:0] grant_index,
    input logic               grant_valid,
    input logic               grant_accept
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic              accepted;
  logic              first_since_reset_q;
  logic [     N-1:0] lowest_request;
  logic [WAIT_W-1:0] wait_q              [N];

  assign accepted = grant_valid && grant_accept;
  assign lowest_request = request & (~request + 1'b1);

  // Until the first accepted grant, requester 0 has priority
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_since_reset_q <= 1'b1;
    end else if (accepted) begin
      first_since_reset_q <= 1'b0;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Grants to others while a requester waits
  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[i] <= '0;
      end else if (!request[i] || (accepted && grant[i])) begin
        wait_q[i] <= '0;
      end else if (accepted) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    a_fair :
    assert property (wait_q[i] < WAIT_W'(N));
  end

  // Grant shape
  a_grant_onehot0 :
  assert property ($onehot0(grant));
  a_grant_valid :
  assert property (grant_valid == (request != '0));
  a_grant_onehot :
  assert property (grant_valid |-> $onehot(grant));
  a_grant_requested :
  assert property ((grant & ~request) == '0);
  a_grant_index :
  assert property (grant_valid |-> grant[grant_index]);

  // Reset priority
  a_reset_priority :
  assert property (first_since_reset_q |-> grant == lowest_request);

  // Known outputs
  a_known :
  assert property (!$isunknown({grant, grant_index, grant_valid}));

endmodule
