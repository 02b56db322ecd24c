// The chain test at the small corner of the build parameters
task automatic kgl_top_sweep_small_body();
  kgl_top_chain_body("tb_kgl_top_sweep_small");
endtask
