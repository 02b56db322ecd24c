// Random lane runs at the default sample width
module tb_kgl_lane_random;

  tb_kgl_lane #(
      .SAMPLE_WIDTH(14),
      .TOP_NAME("tb_kgl_lane_random"),
      .SUITE("random")
  ) u_bench ();

endmodule
