// The chain test at 13-bit samples and merge depth 256
task automatic kgl_top_sweep_mid_body();
  kgl_top_chain_body("tb_kgl_top_sweep_mid");
endtask
