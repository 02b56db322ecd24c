// One kgl_fifo with its stimulus and reference queue
module tb_kgl_fifo_bench #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  logic               rst_n = 1'b1;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic               full;
  logic               empty;

  kgl_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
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

  int unsigned             in_rate = 0;
  int unsigned             out_rate = 0;
  logic        [WIDTH-1:0] reference                    [$];
  logic                    rst_n_past = 1'b0;

  // Coverage of the interesting cases
  int unsigned             seen_full = 0;
  int unsigned             seen_refused = 0;
  int unsigned             seen_push_pop = 0;
  int unsigned             seen_first_cycle_attempt = 0;
  int unsigned             seen_reset_with_data = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] word;
    for (int i = 0; i < int'(WORDS); i++) begin
      word[i*32+:32] = $urandom();
    end
    return word[WIDTH-1:0];
  endfunction

  function automatic void fail(input string what);
    $display("FAIL tb_kgl_fifo: DEPTH=%0d WIDTH=%0d: %s at %0t", DEPTH, WIDTH, what, $time);
    $fatal(1);
  endfunction

  // Driver, holding a refused word as the protocol requires
  always @(posedge clk) begin
    if (!(in_valid && !in_ready) || !rst_n) begin
      in_valid <= $urandom_range(99) < in_rate;
      in_data  <= random_word();
    end
    out_ready <= $urandom_range(99) < out_rate;
  end

  // Reference queue and output checks
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reference.size() != 0) begin
        seen_reset_with_data++;
      end
      reference.delete();
      if (count != '0 || !empty || full || in_ready || out_valid) begin
        fail("outputs not at reset values during reset");
      end
    end else begin
      if (in_ready != (rst_n_past && reference.size() < DEPTH)) begin
        fail($sformatf("in_ready %0b with %0d words", in_ready, reference.size()));
      end
      if (out_valid != (reference.size() != 0)) begin
        fail($sformatf("out_valid %0b with %0d words", out_valid, reference.size()));
      end
      if (int'(count) != reference.size()) begin
        fail($sformatf("count %0d with %0d words", count, reference.size()));
      end
      if (full != (reference.size() == DEPTH) || empty != (reference.size() == 0)) begin
        fail($sformatf("full %0b empty %0b with %0d words", full, empty, reference.size()));
      end
      if (out_valid && out_data != reference[0]) begin
        fail($sformatf("out_data %h, expected %h", out_data, reference[0]));
      end

      if (full) begin
        seen_full++;
      end
      if (in_valid && !in_ready && rst_n_past) begin
        seen_refused++;
      end
      if (in_valid && !rst_n_past) begin
        seen_first_cycle_attempt++;
      end
      if (in_valid && in_ready && out_valid && out_ready) begin
        seen_push_pop++;
      end

      if (out_valid && out_ready) begin
        void'(reference.pop_front());
      end
      if (in_valid && in_ready) begin
        reference.push_back(in_data);
      end
    end
    rst_n_past <= rst_n;
  end

  task automatic run(input int unsigned cycles, input int unsigned in_percent,
                     input int unsigned out_percent);
    in_rate  = in_percent;
    out_rate = out_percent;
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
    in_valid = 1'b0;
    out_ready = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // Directed: fill, push against full, push and pop, drain
    run(DEPTH + 4, 100, 0);
    run(20, 100, 100);
    run(DEPTH + 4, 100, 0);
    run(DEPTH + 4, 0, 100);
    run(10, 100, 100);

    // Random traffic with resets in mid-traffic
    for (int phase = 0; phase < 60; phase++) begin
      run($urandom_range(200, 10), $urandom_range(100), $urandom_range(100));
      if (phase % 10 == 9) begin
        in_rate = 100;
        pulse_reset();
      end
    end
    run(DEPTH + 4, 0, 100);

    // A one-word FIFO is never ready while it holds a word, so it cannot push and pop at once
    if (seen_full == 0 || seen_refused == 0 || (DEPTH > 1 && seen_push_pop == 0) ||
        seen_first_cycle_attempt == 0 || seen_reset_with_data == 0) begin
      fail($sformatf(
           "missed a case: full %0d refused %0d push-pop %0d first %0d reset %0d",
           seen_full,
           seen_refused,
           seen_push_pop,
           seen_first_cycle_attempt,
           seen_reset_with_data
           ));
    end
    done = 1'b1;
  end

endmodule
