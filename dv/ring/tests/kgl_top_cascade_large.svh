// The union test on chips of 32 blocks
task automatic kgl_top_cascade_large_body();
  kgl_top_cascade_union_body("tb_kgl_top_cascade_large");
endtask
