// Random lane runs at the narrowest sample width
module tb_kgl_lane_w12;

  tb_kgl_lane #(
      .SAMPLE_WIDTH(12),
      .TOP_NAME("tb_kgl_lane_w12"),
      .SUITE("random")
  ) u_bench ();

endmodule
