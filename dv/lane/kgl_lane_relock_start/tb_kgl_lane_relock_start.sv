// A commit to an unlocked lane that locks again around the start step, at every lane skew
module tb_kgl_lane_relock_start;

  tb_kgl_lane #(
      .SAMPLE_WIDTH(14),
      .TOP_NAME("tb_kgl_lane_relock_start"),
      .SUITE("relock_at_start")
  ) u_bench ();

endmodule
