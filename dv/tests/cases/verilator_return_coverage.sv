// Built with --coverage-line, the if branch of pick() is taken 8 times (the
// display counts them), but Verilator 5.052 writes 0 for it in coverage.dat.
// It counts 8 once the return is replaced by an assignment to the result.
module repro;
  int taken = 0;

  function automatic int pick(input int value);
    if (value[0]) begin
      taken++;
      return value;
    end
    return -value;
  endfunction

  initial begin
    automatic int sum = 0;
    for (int value = 0; value < 16; value++) begin
      sum += pick(value);
    end
    $display("if branch taken %0d times, sum %0d", taken, sum);
    $finish;
  end
endmodule
