// One kgl_rr_arb with its stimulus and reference pointer
module tb_kgl_rr_arb_bench #(
    parameter int unsigned N = 4
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic               rst_n = 1'b1;
  logic [      N-1:0] request;
  logic [      N-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;
  logic               grant_accept;

  kgl_rr_arb #(
      .N(N)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (request),
      .grant       (grant),
      .grant_index (grant_index),
      .grant_valid (grant_valid),
      .grant_accept(grant_accept)
  );

  // Request patterns
  typedef enum int {
    PATTERN_RANDOM,
    PATTERN_ALL,
    PATTERN_ONE,
    PATTERN_TOP
  } pattern_e;

  pattern_e    pattern = PATTERN_RANDOM;
  int unsigned request_rate = 50;
  int unsigned accept_rate = 100;
  int unsigned pointer = 0;
  int unsigned single = 0;

  // Coverage of the interesting cases
  int unsigned seen_wrap = 0;
  int unsigned seen_refused = 0;
  int unsigned seen_all_rotation = 0;
  int unsigned rotation = 0;

  function automatic void fail(input string what);
    $display("FAIL tb_kgl_rr_arb: N=%0d: %s at %0t", N, what, $time);
    $fatal(1);
  endfunction

  // Driver
  always @(posedge clk) begin
    logic [N-1:0] next_request;
    for (int i = 0; i < int'(N); i++) begin
      next_request[i] = $urandom_range(99) < request_rate;
    end
    case (pattern)
      PATTERN_ALL: next_request = '1;
      PATTERN_ONE: next_request = N'(1) << single;
      PATTERN_TOP: next_request = (N'(1) << (N - 1)) | N'($urandom_range(1));
      default: ;
    endcase
    request <= next_request;
    grant_accept <= $urandom_range(99) < accept_rate;
  end

  // Reference: the first requester at or after the pointer, wrapping
  always @(posedge clk) begin
    int expected;
    if (!rst_n) begin
      pointer  <= 0;
      rotation <= 0;
    end else begin
      expected = -1;
      for (int step = 0; step < int'(N); step++) begin
        int candidate;
        candidate = (int'(pointer) + step) % int'(N);
        if (expected < 0 && request[candidate]) begin
          expected = candidate;
        end
      end

      if (grant_valid != (expected >= 0)) begin
        fail($sformatf("grant_valid %0b for request %b", grant_valid, request));
      end
      if (expected >= 0) begin
        if (grant != N'(1) << expected || int'(grant_index) != expected) begin
          fail($sformatf(
               "grant %b index %0d for request %b pointer %0d, expected %0d",
               grant,
               grant_index,
               request,
               pointer,
               expected
               ));
        end
        if (grant_accept) begin
          pointer <= (expected + 1) % int'(N);
          if (expected < int'(pointer)) begin
            seen_wrap++;
          end
          if (pattern == PATTERN_ALL && expected == int'(rotation)) begin
            rotation <= (rotation + 1) % N;
            if (expected == int'(N) - 1) begin
              seen_all_rotation++;
            end
          end
        end else begin
          seen_refused++;
        end
      end else if (grant != '0) begin
        fail($sformatf("grant %b with no request", grant));
      end
    end
  end

  task automatic run(input int unsigned cycles, input pattern_e run_pattern,
                     input int unsigned request_percent, input int unsigned accept_percent);
    pattern = run_pattern;
    request_rate = request_percent;
    accept_rate = accept_percent;
    repeat (cycles) @(posedge clk);
  endtask

  // Reset falls and rises between clock edges, as the asynchronous input may
  task automatic pulse_reset();
    repeat ($urandom_range(3, 1)) #1;
    rst_n = 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    repeat ($urandom_range(3, 1)) #1;
    rst_n = 1'b1;
  endtask

  initial begin
    done = 1'b0;
    request = '0;
    grant_accept = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Directed: full rotation, each requester alone, the top requester, stalls
    run(3 * N, PATTERN_ALL, 0, 100);
    for (int i = 0; i < int'(N); i++) begin
      single = i;
      run(3, PATTERN_ONE, 0, 100);
    end
    run(4 * N, PATTERN_TOP, 0, 100);
    run(4 * N, PATTERN_ALL, 0, 30);

    // Random traffic with resets in mid-traffic
    for (int phase = 0; phase < 40; phase++) begin
      run($urandom_range(200, 10), PATTERN_RANDOM, $urandom_range(100), $urandom_range(100));
      if (phase % 10 == 9) begin
        pulse_reset();
      end
    end

    if (seen_wrap == 0 || seen_refused == 0 || seen_all_rotation == 0) begin
      fail($sformatf(
           "missed a case: wrap %0d refused %0d rotation %0d",
           seen_wrap,
           seen_refused,
           seen_all_rotation
           ));
    end
    done = 1'b1;
  end

endmodule
