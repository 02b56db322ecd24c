// The union test on chips of 4 blocks
task automatic kgl_top_cascade_small_body();
  kgl_top_cascade_union_body("tb_kgl_top_cascade_small");
endtask
