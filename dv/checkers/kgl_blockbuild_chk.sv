// Bound checker of kgl_blockbuild
module kgl_blockbuild_chk
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    input kgl_count_t ctrl_time_count,
    input logic ctrl_time_step,

    input logic [NUM_BLOCKS-1:0] lane_build_hit_valid,
    input logic [NUM_BLOCKS-1:0] intake_skid_ready,

    input logic [NUM_BLOCKS-1:0] tables_position_write,
    input logic [NUM_BLOCKS-1:0] tables_position_lookup,
    input logic [NUM_BLOCKS-1:0] tables_calibration_write,
    input logic [NUM_BLOCKS-1:0] tables_calibration_lookup,

    input logic build_admit_single_valid,
    input kgl_single_t build_admit_single,
    input kgl_single_event_t build_ctrl_event,
    input logic build_ctrl_idle
);

  localparam int unsigned BLOCK_INDEX_W = $clog2(NUM_BLOCKS);

  logic [NUM_BLOCKS-1:0] last_valid_q;
  kgl_time_t [NUM_BLOCKS-1:0] last_time_q;
  logic [BLOCK_INDEX_W-1:0] single_block;
  logic time_ordered;
  kgl_count_t count_q;
  logic count_valid_q;
  logic count_loaded;

  // Last single time per block
  assign single_block = BLOCK_INDEX_W'(build_admit_single.block);
  assign time_ordered = !last_valid_q[single_block] || time_before(
      last_time_q[single_block], build_admit_single.time_stamp
  );

  // An accepted sync may load an earlier count, so the order starts again at
  // every strobe that does not bring the next count
  always_ff @(posedge clk) begin
    count_q <= ctrl_time_count;
    count_valid_q <= rst_n;
  end

  assign count_loaded = count_valid_q && ctrl_time_step && (ctrl_time_count != count_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= '0;
    end else if (count_loaded) begin
      last_valid_q <= '0;
    end else if (build_admit_single_valid) begin
      last_valid_q[single_block] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (build_admit_single_valid) begin
      last_time_q[single_block] <= build_admit_single.time_stamp;
    end
  end

  // Intake
  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    skid_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(lane_build_hit_valid[block] && !intake_skid_ready[block]))
    else $error("block %0d hit arrived at a full skid buffer", block);
  end

  // Output
  single_block_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !build_admit_single_valid || (32'(build_admit_single.block) < NUM_BLOCKS))
  else $error("single names block %0d", build_admit_single.block);

  one_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(build_admit_single_valid && build_ctrl_event.valid))
  else $error("single and drop event in one cycle");

  drop_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      !build_ctrl_event.valid || build_ctrl_event.kind == SINGLE_INVALID_ENERGY ||
      build_ctrl_event.kind == SINGLE_DISABLED)
  else $error("unexpected drop kind %0d", build_ctrl_event.kind);

  block_order :
  assert property (@(posedge clk) disable iff (!rst_n) !build_admit_single_valid || time_ordered)
  else
    $error(
        "block %0d single time %0h not after %0h",
        single_block,
        build_admit_single.time_stamp,
        last_time_q[single_block]
    );

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !build_ctrl_idle || !(build_admit_single_valid || build_ctrl_event.valid))
  else $error("idle with a record leaving");

  // The table handshake is asserted on the same signals by kgl_ctrl_chk
  // (a_table_start_alone, a_table_request_held, a_table_done_answers)

  // A table write is decided a cycle ahead and must never meet a lookup
  table_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tables_position_write & tables_position_lookup) == '0 &&
      (tables_calibration_write & tables_calibration_lookup) == '0)
  else $error("table write in a lookup cycle of its block");

endmodule
