// Random lane runs at the widest sample width
module tb_kgl_lane_w16;

  tb_kgl_lane #(
      .SAMPLE_WIDTH(16),
      .TOP_NAME("tb_kgl_lane_w16"),
      .SUITE("random")
  ) u_bench ();

endmodule
