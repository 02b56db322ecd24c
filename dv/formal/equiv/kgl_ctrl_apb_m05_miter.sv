// Gold and gate kgl_ctrl_apb on one bus and one set of register files
module kgl_ctrl_apb_m05_miter
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic reset_request,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,

    input logic [31:0] regs_apb_data,
    input logic [31:0] regs_apb_live_data,
    input logic [NUM_BLOCKS-1:0][31:0] blocks_apb_data,
    input logic regs_apb_run,
    input logic status_apb_idle,
    input logic [COINC_WINDOW_W-1:0] regs_apb_coinc_window,
    input logic [COINC_DELAY_W-1:0] regs_apb_coinc_delay,
    input kgl_table_e regs_apb_table_select,
    input logic [BLOCK_W-1:0] regs_apb_table_block,
    input logic [TABLE_INDEX_W-1:0] regs_apb_table_index,
    input logic build_ctrl_table_done,
    input logic [31:0] build_ctrl_table_data
);

  // Reset in the first cycle, and at will later
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  typedef struct packed {
    logic [31:0] prdata;
    logic pready;
    logic pslverr;
    logic [6:0] regs_word;
    logic [31:0] regs_wdata;
    logic regs_write;
    logic regs_time_read;
    logic regs_table_step;
    logic [5:0] blocks_word;
    logic [BLOCK_W-1:0] blocks_index;
    logic blocks_write;
    logic [NUM_BLOCKS-1:0] walk_write;
    logic [4:0] walk_index;
    logic [WALK_W-1:0] walk_data;
    logic table_valid;
    kgl_table_req_t table_req;
  } apb_outputs_t;

  apb_outputs_t gold;
  apb_outputs_t gate;

  kgl_ctrl_apb #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_gold (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_prdata            (gold.prdata),
      .apb_pready            (gold.pready),
      .apb_pslverr           (gold.pslverr),
      .apb_regs_word         (gold.regs_word),
      .apb_regs_wdata        (gold.regs_wdata),
      .apb_regs_write        (gold.regs_write),
      .apb_regs_time_read    (gold.regs_time_read),
      .apb_regs_table_step   (gold.regs_table_step),
      .apb_blocks_word       (gold.blocks_word),
      .apb_blocks_index      (gold.blocks_index),
      .apb_blocks_write      (gold.blocks_write),
      .regs_apb_data         (regs_apb_data),
      .regs_apb_live_data    (regs_apb_live_data),
      .blocks_apb_data       (blocks_apb_data),
      .regs_apb_run          (regs_apb_run),
      .status_apb_idle       (status_apb_idle),
      .regs_apb_coinc_window (regs_apb_coinc_window),
      .regs_apb_coinc_delay  (regs_apb_coinc_delay),
      .regs_apb_table_select (regs_apb_table_select),
      .regs_apb_table_block  (regs_apb_table_block),
      .regs_apb_table_index  (regs_apb_table_index),
      .ctrl_lane_walk_write  (gold.walk_write),
      .ctrl_lane_walk_index  (gold.walk_index),
      .ctrl_lane_walk_data   (gold.walk_data),
      .ctrl_build_table_valid(gold.table_valid),
      .ctrl_build_table_req  (gold.table_req),
      .build_ctrl_table_done (build_ctrl_table_done),
      .build_ctrl_table_data (build_ctrl_table_data)
  );

  kgl_ctrl_apb_gate #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_gate (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_prdata            (gate.prdata),
      .apb_pready            (gate.pready),
      .apb_pslverr           (gate.pslverr),
      .apb_regs_word         (gate.regs_word),
      .apb_regs_wdata        (gate.regs_wdata),
      .apb_regs_write        (gate.regs_write),
      .apb_regs_time_read    (gate.regs_time_read),
      .apb_regs_table_step   (gate.regs_table_step),
      .apb_blocks_word       (gate.blocks_word),
      .apb_blocks_index      (gate.blocks_index),
      .apb_blocks_write      (gate.blocks_write),
      .regs_apb_data         (regs_apb_data),
      .regs_apb_live_data    (regs_apb_live_data),
      .blocks_apb_data       (blocks_apb_data),
      .regs_apb_run          (regs_apb_run),
      .status_apb_idle       (status_apb_idle),
      .regs_apb_coinc_window (regs_apb_coinc_window),
      .regs_apb_coinc_delay  (regs_apb_coinc_delay),
      .regs_apb_table_select (regs_apb_table_select),
      .regs_apb_table_block  (regs_apb_table_block),
      .regs_apb_table_index  (regs_apb_table_index),
      .ctrl_lane_walk_write  (gate.walk_write),
      .ctrl_lane_walk_index  (gate.walk_index),
      .ctrl_lane_walk_data   (gate.walk_data),
      .ctrl_build_table_valid(gate.table_valid),
      .ctrl_build_table_req  (gate.table_req),
      .build_ctrl_table_done (build_ctrl_table_done),
      .build_ctrl_table_data (build_ctrl_table_data)
  );

  // Registers without reset start alike
  always_comb begin
    if (!started_q) begin
      assume (u_gold.address_q == u_gate.address_q);
      assume (u_gold.wdata_q == u_gate.wdata_q);
      assume (u_gold.strobe_q == u_gate.strobe_q);
      assume (u_gold.table_select_q == u_gate.table_select_q);
      assume (u_gold.table_block_q == u_gate.table_block_q);
      assume (u_gold.table_index_q == u_gate.table_index_q);
      assume (u_gold.table_req_q == u_gate.table_req_q);
      assume (u_gold.walk_index_q == u_gate.walk_index_q);
      assume (u_gold.walk_data_q == u_gate.walk_data_q);
    end
  end

  // Outputs
  assert property (@(posedge clk) gold == gate);

  // State outside the fault stays in step
  assert property (@(posedge clk) u_gold.decode_q == u_gate.decode_q);
  assert property (@(posedge clk) u_gold.table_q == u_gate.table_q);
  assert property (@(posedge clk) u_gold.write_q == u_gate.write_q);
  assert property (@(posedge clk) u_gold.address_q == u_gate.address_q);
  assert property (@(posedge clk) u_gold.wdata_q == u_gate.wdata_q);
  assert property (@(posedge clk) u_gold.strobe_q == u_gate.strobe_q);
  assert property (@(posedge clk) u_gold.global_s2_q == u_gate.global_s2_q);
  assert property (@(posedge clk) u_gold.mapped_s2_q == u_gate.mapped_s2_q);
  assert property (@(posedge clk) u_gold.read_only_s2_q == u_gate.read_only_s2_q);
  assert property (@(posedge clk) u_gold.run_static_s2_q == u_gate.run_static_s2_q);
  assert property (@(posedge clk) u_gold.table_data_s2_q == u_gate.table_data_s2_q);
  assert property (@(posedge clk) u_gold.walk_s2_q == u_gate.walk_s2_q);
  assert property (@(posedge clk) u_gold.check_q == u_gate.check_q);
  assert property (@(posedge clk) u_gold.synced_q == u_gate.synced_q);
  assert property (@(posedge clk) u_gold.table_addr_ok_q == u_gate.table_addr_ok_q);
  assert property (@(posedge clk) u_gold.table_step_ok_q == u_gate.table_step_ok_q);
  assert property (@(posedge clk) u_gold.table_select_q == u_gate.table_select_q);
  assert property (@(posedge clk) u_gold.table_block_q == u_gate.table_block_q);
  assert property (@(posedge clk) u_gold.table_index_q == u_gate.table_index_q);
  assert property (@(posedge clk) u_gold.walk_index_q == u_gate.walk_index_q);
  assert property (@(posedge clk) u_gold.time_low_s2_q == u_gate.time_low_s2_q);
  assert property (@(posedge clk) u_gold.live_s2_q == u_gate.live_s2_q);
  assert property (@(posedge clk) u_gold.global_data_s2_q == u_gate.global_data_s2_q);
  assert property (@(posedge clk) u_gold.block_data_s2_q == u_gate.block_data_s2_q);
  assert property (@(posedge clk) u_gold.error_q == u_gate.error_q);
  assert property (@(posedge clk) u_gold.table_data_q == u_gate.table_data_q);
  assert property (@(posedge clk) u_gold.pready_q == u_gate.pready_q);
  assert property (@(posedge clk) u_gold.prdata_q == u_gate.prdata_q);
  assert property (@(posedge clk) u_gold.table_valid_q == u_gate.table_valid_q);
  assert property (@(posedge clk) u_gold.table_req_q == u_gate.table_req_q);
  assert property (@(posedge clk) u_gold.walk_write_q == u_gate.walk_write_q);
  assert property (@(posedge clk) u_gold.walk_data_q == u_gate.walk_data_q);

  // The run-static write flags agree from the first check cycle after a
  // reset, and before it no access has completed or is completing
  logic checked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
    end else if (u_gold.check_q) begin
      checked_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) !checked_q ||
      (u_gold.run_static_write_q == u_gate.run_static_write_q));
  assert property (@(posedge clk) checked_q || (!u_gold.pready_q && !u_gold.table_q));

endmodule
