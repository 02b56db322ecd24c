// Round-robin arbiter, one grant per cycle.
// A thermometer mask holds the requesters at or above the priority pointer.
// The lowest masked request wins, or the lowest request overall when no
// masked one is left. Both searches are log-depth prefix ORs, and the mask
// for the next cycle is the same prefix shifted past the winner.
module kgl_rr_arb #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index,
    output logic               grant_valid,
    input  logic               grant_accept
);

  if (N < 2) begin : g_size_check
    $error("kgl_rr_arb needs at least two requesters");
  end

  // Inclusive prefix OR, bit i is set when any bit at or below i is set
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] value);
    logic [N-1:0] result;
    result = value;
    for (int shift = 1; shift < int'(N); shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // Requesters whose index has the given bit set
  function automatic logic [N-1:0] index_mask(input int index_bit);
    logic [N-1:0] mask;
    for (int i = 0; i < int'(N); i++) begin
      mask[i] = ((i >> index_bit) & 1) != 0;
    end
    return mask;
  endfunction

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_prefix;
  logic [N-1:0] request_prefix;
  logic         masked_any;
  logic [N-1:0] mask_next;

  assign masked_request = request & mask_q;
  assign masked_prefix  = prefix_or(masked_request);
  assign request_prefix = prefix_or(request);
  assign masked_any     = masked_prefix[N-1];

  // Winner and next mask
  always_comb begin
    if (masked_any) begin
      grant     = masked_request & ~(masked_prefix << 1);
      mask_next = masked_prefix << 1;
    end else begin
      grant     = request & ~(request_prefix << 1);
      mask_next = request_prefix << 1;
    end
  end

  assign grant_valid = request_prefix[N-1];

  // Index bits as OR trees over the one-hot grant
  for (genvar index_bit = 0; index_bit < INDEX_W; index_bit++) begin : g_index
    assign grant_index[index_bit] = |(grant & index_mask(index_bit));
  end

  // Priority pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (grant_valid && grant_accept) begin
      mask_q <= mask_next;
    end
  end

endmodule
