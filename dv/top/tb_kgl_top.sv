// Top-level testbench: one build per configuration, the test chosen by +test=<name>
module tb_kgl_top #(
    parameter int unsigned NUM_BLOCKS   = 16,
    parameter int unsigned SAMPLE_WIDTH = 14,
    parameter int unsigned MERGE_DEPTH  = 128
);
  import kgl_top_tb_pkg::*;

  bit          test_started = 1'b0;
  logic [63:0] casc_tdata;
  logic        casc_tvalid;
  logic        casc_tlast;
  logic        casc_tready;

  // A chip alone: nothing arrives on the cascade port and its output is always taken
  kgl_top_bench #(
      .NUM_BLOCKS  (NUM_BLOCKS),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .MERGE_DEPTH (MERGE_DEPTH)
  ) u_bench (
      .ring_clk     (1'b0),
      .m_casc_tdata (casc_tdata),
      .m_casc_tvalid(casc_tvalid),
      .m_casc_tlast (casc_tlast),
      .m_casc_tready(1'b1),
      .s_casc_tdata ('0),
      .s_casc_tvalid(1'b0),
      .s_casc_tlast (1'b0),
      .s_casc_tready(casc_tready)
  );

  // Output stream of two runs, for the tests that compare them
  kgl_top_stream_log #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_log (
      .clk   (u_bench.clk),
      .rst_n (u_bench.rst_n),
      .tdata (u_bench.m_axis_tdata),
      .tvalid(u_bench.m_axis_tvalid),
      .tready(u_bench.m_axis_tready),
      .tlast (u_bench.m_axis_tlast)
  );

  function automatic bit test_selected(input string name);
    string test;
    return $value$plusargs("test=%s", test) && test == name;
  endfunction

  // Seed from +seed (1 by default), which also seeds the calling process
  function automatic int test_seed();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    return seed;
  endfunction

  // Includes dv/top/tests/<name>.svh and runs <name>_body() under +test=<name>
`define KGL_TOP_TEST(name) \
  `include `"name.svh`" \
  initial begin \
    if (test_selected(`"name`")) begin \
      test_started = 1'b1; \
      name``_body(); \
    end \
  end

  `KGL_TOP_TEST(kgl_top_reset)
  `KGL_TOP_TEST(kgl_top_chain)
  `KGL_TOP_TEST(kgl_top_pairs)
  `KGL_TOP_TEST(kgl_top_time)
  `KGL_TOP_TEST(kgl_top_static)
  `KGL_TOP_TEST(kgl_top_target2)
  `KGL_TOP_TEST(kgl_top_backlog)
  `KGL_TOP_TEST(kgl_top_holdoff32)
  `KGL_TOP_TEST(kgl_top_sweep_small)
  `KGL_TOP_TEST(kgl_top_sweep_mid)
  `KGL_TOP_TEST(kgl_top_snapshot)
  `KGL_TOP_TEST(kgl_top_isolation)
  `KGL_TOP_TEST(kgl_top_reconfig)
  `KGL_TOP_TEST(kgl_top_counters)
  `KGL_TOP_TEST(kgl_top_coinc_loss)
  `KGL_TOP_TEST(kgl_top_long_stall)
  `KGL_TOP_TEST(kgl_top_overload)
  `KGL_TOP_TEST(kgl_top_late)
  `KGL_TOP_TEST(kgl_top_reset_stall)
  `KGL_TOP_TEST(kgl_top_relock)
  `KGL_TOP_TEST(kgl_top_relock_drain)
  `KGL_TOP_TEST(kgl_top_window_overflow)
  `KGL_TOP_TEST(kgl_top_commit_phase)
  `KGL_TOP_TEST(kgl_top_commit_frame)
  `KGL_TOP_TEST(kgl_top_delay_backpressure)
  `KGL_TOP_TEST(kgl_top_relock_apply_cycle)
  `KGL_TOP_TEST(kgl_top_channels)
  `KGL_TOP_TEST(kgl_top_reject)
  `KGL_TOP_TEST(kgl_top_frame_counts)
  `KGL_TOP_TEST(kgl_top_list_shares)
  `KGL_TOP_TEST(kgl_top_accuracy)
  `KGL_TOP_TEST(kgl_top_random)
  `KGL_TOP_TEST(kgl_top_drain_relock_early)
  `KGL_TOP_TEST(kgl_top_relock_bucket)
  `KGL_TOP_TEST(kgl_top_relock_twice)
  `KGL_TOP_TEST(kgl_top_coinc_trickle)
  `KGL_TOP_TEST(kgl_top_coinc_quiet_stall)

  // Every test starts at time 0, so none has started by now when the name is unknown
  initial begin
    string test;
    #1;
    if (!test_started) begin
      if (!$value$plusargs("test=%s", test)) begin
        test = "(none)";
      end
      $display("FAIL tb_kgl_top: unknown test %s", test);
      $fatal(1);
    end
  end

endmodule
