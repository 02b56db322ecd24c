// The chain test at the small corner of the build parameters
module tb_kgl_top_sweep_small;

  tb_kgl_top_chain #(
      .NUM_BLOCKS  (4),
      .SAMPLE_WIDTH(12),
      .MERGE_DEPTH (64),
      .TEST_NAME   ("tb_kgl_top_sweep_small")
  ) u_test ();

endmodule
