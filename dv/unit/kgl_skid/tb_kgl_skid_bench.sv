// One kgl_skid with its stimulus and reference queue
module tb_kgl_skid_bench #(
    parameter int unsigned WIDTH = 8
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned WORDS = (WIDTH + 31) / 32;
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned STREAM_CYCLES = 50;

  logic             rst_n = 1'b1;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  kgl_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  int unsigned             in_rate = 0;
  int unsigned             out_rate = 0;
  logic        [WIDTH-1:0] reference                    [$];
  logic                    rst_n_past = 1'b0;
  int unsigned             streak = 0;

  // Coverage of the interesting cases
  int unsigned             seen_full = 0;
  int unsigned             seen_stream = 0;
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
    $display("FAIL tb_kgl_skid: WIDTH=%0d: %s at %0t", WIDTH, what, $time);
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
      streak <= 0;
      if (in_ready || out_valid) begin
        fail("ready or valid during reset");
      end
    end else begin
      if (in_ready != (rst_n_past && reference.size() < ENTRIES)) begin
        fail($sformatf("in_ready %0b with %0d words", in_ready, reference.size()));
      end
      if (out_valid != (reference.size() != 0)) begin
        fail($sformatf("out_valid %0b with %0d words", out_valid, reference.size()));
      end
      if (out_valid && out_data != reference[0]) begin
        fail($sformatf("out_data %h, expected %h", out_data, reference[0]));
      end

      if (reference.size() == ENTRIES) begin
        seen_full++;
      end
      if (in_valid && !rst_n_past) begin
        seen_first_cycle_attempt++;
      end

      // Full throughput means a transfer on both sides in every cycle
      if (in_valid && in_ready && out_valid && out_ready) begin
        streak <= streak + 1;
        if (streak + 1 == STREAM_CYCLES) begin
          seen_stream++;
        end
      end else begin
        streak <= 0;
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

    // Directed: stream, fill, stall and release, drain
    run(STREAM_CYCLES + 10, 100, 100);
    run(6, 100, 0);
    run(6, 100, 100);
    run(6, 0, 100);
    run(STREAM_CYCLES + 10, 100, 100);

    // Random traffic with resets in mid-traffic
    for (int phase = 0; phase < 60; phase++) begin
      run($urandom_range(200, 10), $urandom_range(100), $urandom_range(100));
      if (phase % 10 == 9) begin
        in_rate  = 100;
        out_rate = 0;
        pulse_reset();
      end
    end
    run(10, 0, 100);

    if (seen_full == 0 || seen_stream == 0 || seen_first_cycle_attempt == 0 ||
        seen_reset_with_data == 0) begin
      fail($sformatf(
           "missed a case: full %0d stream %0d first %0d reset %0d",
           seen_full,
           seen_stream,
           seen_first_cycle_attempt,
           seen_reset_with_data
           ));
    end
    done = 1'b1;
  end

endmodule
