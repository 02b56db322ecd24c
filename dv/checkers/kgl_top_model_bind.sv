// Model comparison at the block builder, for the top-level tests only

bind kgl_blockbuild kgl_top_model_chk #(
    .NUM_BLOCKS(NUM_BLOCKS)
) u_top_model_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .lane_build_hit_valid    (lane_build_hit_valid),
    .lane_build_hit          (lane_build_hit),
    .build_admit_single_valid(build_admit_single_valid),
    .build_admit_single      (build_admit_single)
);
