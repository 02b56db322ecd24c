// One kgl_reset_sync with random reset timing
module tb_kgl_reset_sync_bench #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    output logic done
);

  logic        rst_n = 1'b1;
  logic        rst_sync_n;

  // Rising edges seen with rst_n high since it last fell
  int unsigned edges = 0;
  int unsigned releases = 0;
  int unsigned short_pulses = 0;

  kgl_reset_sync #(
      .STAGES(STAGES)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  function automatic void fail(input string what);
    $display("FAIL tb_kgl_reset_sync: STAGES=%0d: %s at %0t", STAGES, what, $time);
    $fatal(1);
  endfunction

  // The output must follow rst_n low at once, and rise on the
  // STAGES-th rising edge after rst_n rose.
  always @(negedge rst_n) begin
    edges = 0;
    #0.1;
    if (rst_sync_n) begin
      fail("rst_sync_n still high after rst_n fell");
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      edges = edges + 1;
    end
    #0.1;
    if (rst_sync_n != (edges >= STAGES)) begin
      fail($sformatf("rst_sync_n %0b after %0d edges with rst_n high", rst_sync_n, edges));
    end
    if (rst_sync_n && edges == STAGES) begin
      releases++;
    end
  end

  initial begin
    done = 1'b0;
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);

    // Releases and assertions at 100 ps steps across the 4 ns cycle
    for (int pulse = 0; pulse < 200; pulse++) begin
      repeat ($urandom_range(39, 1)) #0.1;
      rst_n = 1'b1;
      if (pulse % 4 == 3) begin
        // Pulse low for less than a cycle, between two edges or across one
        repeat ($urandom_range(30, 2)) #0.1;
        rst_n = 1'b0;
        short_pulses++;
        repeat ($urandom_range(10, 1)) #0.1;
        rst_n = 1'b1;
      end
      repeat ($urandom_range(STAGES + 3, 1)) @(posedge clk);
      repeat ($urandom_range(39, 1)) #0.1;
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
    end

    if (releases < 50 || short_pulses == 0) begin
      fail($sformatf("missed a case: releases %0d short pulses %0d", releases, short_pulses));
    end
    done = 1'b1;
  end

endmodule
