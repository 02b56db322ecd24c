// Rare lane paths: an early relock in a timed drain, a hit lost as it leaves, a saturated stuck run
module tb_kgl_lane_edges;

  tb_kgl_lane #(
      .SAMPLE_WIDTH(14),
      .TOP_NAME("tb_kgl_lane_edges"),
      .SUITE("edges")
  ) u_bench ();

endmodule
