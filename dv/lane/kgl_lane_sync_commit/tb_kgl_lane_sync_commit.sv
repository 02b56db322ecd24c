// Syncs that load the next count while a commit waits, at every lane skew
module tb_kgl_lane_sync_commit;

  tb_kgl_lane #(
      .SAMPLE_WIDTH(14),
      .TOP_NAME("tb_kgl_lane_sync_commit"),
      .SUITE("sync_commit")
  ) u_bench ();

endmodule
