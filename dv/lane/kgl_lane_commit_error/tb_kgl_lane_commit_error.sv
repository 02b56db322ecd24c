// Tag errors after a taken commit, at the default sample width
module tb_kgl_lane_commit_error;

  tb_kgl_lane #(
      .SAMPLE_WIDTH(14),
      .TOP_NAME("tb_kgl_lane_commit_error"),
      .SUITE("commit_error")
  ) u_bench ();

endmodule
