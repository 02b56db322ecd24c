// Lock lost inside a drain at every lane skew, at the default sample width
module tb_kgl_lane_drain_lock;

  tb_kgl_lane #(
      .SAMPLE_WIDTH(14),
      .TOP_NAME("tb_kgl_lane_drain_lock"),
      .SUITE("drain_lock_loss")
  ) u_bench ();

endmodule
