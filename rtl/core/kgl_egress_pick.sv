// Rotating first-set search: the lowest request at or above start, else the lowest request
module kgl_egress_pick #(
    parameter  int unsigned N       = 16,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] request,
    input  logic [INDEX_W-1:0] start,
    output logic               found,
    output logic [INDEX_W-1:0] index
);

  logic [N-1:0] upper;
  logic [N-1:0] upper_request;
  logic [N-1:0] first;

  always_comb begin
    for (int i = 0; i < int'(N); i++) begin
      upper[i] = INDEX_W'(i) >= start;
    end
  end

  assign upper_request = request & upper;

  // Lowest set bit of the upper half, or of all requests
  assign first = (upper_request != '0) ? upper_request & (~upper_request + 1'b1)
                                       : request & (~request + 1'b1);

  assign found = request != '0;

  always_comb begin
    index = '0;
    for (int i = 0; i < int'(N); i++) begin
      if (first[i]) begin
        index = index | INDEX_W'(i);
      end
    end
  end

endmodule
