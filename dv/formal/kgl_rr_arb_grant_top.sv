// kgl_rr_arb under free requests and accepts, reset in the first cycle only
module kgl_rr_arb_grant_top #(
    parameter  int unsigned N       = 5,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic         clk,
    input logic [N-1:0] request,
    input logic         grant_accept
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;

  kgl_rr_arb #(
      .N(N)
  ) u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (request),
      .grant       (grant),
      .grant_index (grant_index),
      .grant_valid (grant_valid),
      .grant_accept(grant_accept)
  );

  // Accepted grants to others while a requester waits
  logic                            accepted;
  logic        [N-1:0][WAIT_W-1:0] wait_q;
  logic        [N-1:0]             wait_bounded;
  int unsigned                     pointer;

  assign accepted = grant_valid && grant_accept;

  always_comb begin
    pointer = N;
    for (int i = int'(N) - 1; i >= 0; i--) begin
      if (u_arb.mask_q[i]) begin
        pointer = i;
      end
    end
    if (pointer == N) begin
      pointer = 0;
    end
  end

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

    // A waiting requester is never passed by the pointer
    assign wait_bounded[i] = int'(wait_q[i]) + ((i + int'(N) - int'(pointer)) % int'(N)) < int'(N);
  end

  // Grant shape
  a_one_grant :
  assert property (@(posedge clk) !rst_n || ((grant & (grant - 1'b1)) == '0));

  a_grant_requested :
  assert property (@(posedge clk) !rst_n || ((grant & ~request) == '0));

  a_grant_valid :
  assert property (@(posedge clk) !rst_n || (grant_valid == (request != '0)) &&
      (!grant_valid || (grant != '0)));

  a_grant_index :
  assert property (@(posedge clk) !rst_n || !grant_valid || grant[grant_index]);

  // A steady requester is granted within N accepted grants
  a_fair :
  assert property (@(posedge clk) !rst_n || (wait_bounded == '1));

  // Mask is always a run of ones up to the top requester
  a_mask_shape :
  assert property (@(posedge clk) !rst_n || ((u_arb.mask_q | (u_arb.mask_q << 1)) == u_arb.mask_q));

endmodule
