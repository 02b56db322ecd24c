// Gold and gate kgl_build_tables on the same lookups and table requests
module kgl_build_tables_m26_miter
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic reset_request,

    input logic anger_tables_valid_s13,
    input logic anger_tables_read_s13,
    input logic [BLOCK_W-1:0] anger_tables_block_s13,
    input logic [POSITION_W-1:0] anger_tables_x_s13,
    input logic [POSITION_W-1:0] anger_tables_y_s13,
    input logic anger_tables_valid_s12,
    input logic anger_tables_bypass_s12,
    input logic [BLOCK_W-1:0] anger_tables_block_s12,

    input logic ctrl_build_table_valid,
    input kgl_table_req_t ctrl_build_table_req
);

  // Reset in the first cycle, and at will later
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  typedef struct packed {
    logic [CRYSTAL_W-1:0] crystal;
    logic [GAIN_W-1:0] gain;
    logic [FINE_OFFSET_W-1:0] fine;
    logic enable;
    logic table_done;
    logic [31:0] table_data;
  } tables_outputs_t;

  tables_outputs_t gold;
  tables_outputs_t gate;

  kgl_build_tables #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_gold (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .anger_tables_valid_s13  (anger_tables_valid_s13),
      .anger_tables_read_s13   (anger_tables_read_s13),
      .anger_tables_block_s13  (anger_tables_block_s13),
      .anger_tables_x_s13      (anger_tables_x_s13),
      .anger_tables_y_s13      (anger_tables_y_s13),
      .anger_tables_valid_s12  (anger_tables_valid_s12),
      .anger_tables_bypass_s12 (anger_tables_bypass_s12),
      .anger_tables_block_s12  (anger_tables_block_s12),
      .tables_build_crystal_s17(gold.crystal),
      .tables_build_gain_s17   (gold.gain),
      .tables_build_fine_s17   (gold.fine),
      .tables_build_enable_s17 (gold.enable),
      .ctrl_build_table_valid  (ctrl_build_table_valid),
      .ctrl_build_table_req    (ctrl_build_table_req),
      .build_ctrl_table_done   (gold.table_done),
      .build_ctrl_table_data   (gold.table_data)
  );

  kgl_build_tables_gate #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_gate (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .anger_tables_valid_s13  (anger_tables_valid_s13),
      .anger_tables_read_s13   (anger_tables_read_s13),
      .anger_tables_block_s13  (anger_tables_block_s13),
      .anger_tables_x_s13      (anger_tables_x_s13),
      .anger_tables_y_s13      (anger_tables_y_s13),
      .anger_tables_valid_s12  (anger_tables_valid_s12),
      .anger_tables_bypass_s12 (anger_tables_bypass_s12),
      .anger_tables_block_s12  (anger_tables_block_s12),
      .tables_build_crystal_s17(gate.crystal),
      .tables_build_gain_s17   (gate.gain),
      .tables_build_fine_s17   (gate.fine),
      .tables_build_enable_s17 (gate.enable),
      .ctrl_build_table_valid  (ctrl_build_table_valid),
      .ctrl_build_table_req    (ctrl_build_table_req),
      .build_ctrl_table_done   (gate.table_done),
      .build_ctrl_table_data   (gate.table_data)
  );

  // Same data state in both copies before the reset
  always_comb begin
    if (!started_q) begin
      assume (u_gold.read_s14 == u_gate.read_s14);
      assume (u_gold.block_s14 == u_gate.block_s14);
      assume (u_gold.byte_s14 == u_gate.byte_s14);
      assume (u_gold.bypass_crystal_s14 == u_gate.bypass_crystal_s14);
      assume (u_gold.read_s15 == u_gate.read_s15);
      assume (u_gold.block_s15 == u_gate.block_s15);
      assume (u_gold.crystal_s15 == u_gate.crystal_s15);
      assume (u_gold.read_s16 == u_gate.read_s16);
      assume (u_gold.block_s16 == u_gate.block_s16);
      assume (u_gold.crystal_s16 == u_gate.crystal_s16);
      assume (gold.crystal == gate.crystal);
      assume (gold.gain == gate.gain);
      assume (gold.fine == gate.fine);
      assume (gold.enable == gate.enable);
      assume (u_gold.access_req_q == u_gate.access_req_q);
      assume (u_gold.access_word_q == u_gate.access_word_q);
      assume (gold.table_data == gate.table_data);
    end
  end

  // The RAMs are the same in both copies and see the same requests (checked
  // below), so they return the same read data a cycle later
  always_comb begin
    assume (u_gold.position_rd_data == u_gate.position_rd_data);
    assume (u_gold.calibration_rd_data == u_gate.calibration_rd_data);
  end

  assert property (@(posedge clk) u_gold.position_en == u_gate.position_en);
  assert property (@(posedge clk) u_gold.position_wr_en == u_gate.position_wr_en);
  assert property (@(posedge clk) u_gold.position_addr == u_gate.position_addr);
  assert property (@(posedge clk) u_gold.access_write_word == u_gate.access_write_word);
  assert property (@(posedge clk) u_gold.calibration_en == u_gate.calibration_en);
  assert property (@(posedge clk) u_gold.calibration_wr_en == u_gate.calibration_wr_en);
  assert property (@(posedge clk) u_gold.calibration_addr == u_gate.calibration_addr);
  assert property (@(posedge clk)
      u_gold.access_write_calibration == u_gate.access_write_calibration);

  // Outputs
  assert property (@(posedge clk) gold == gate);

  // State stays in step
  assert property (@(posedge clk) u_gold.valid_s14 == u_gate.valid_s14);
  assert property (@(posedge clk) u_gold.valid_s15 == u_gate.valid_s15);
  assert property (@(posedge clk) u_gold.valid_s16 == u_gate.valid_s16);
  assert property (@(posedge clk) u_gold.read_s14 == u_gate.read_s14);
  assert property (@(posedge clk) u_gold.block_s14 == u_gate.block_s14);
  assert property (@(posedge clk) u_gold.byte_s14 == u_gate.byte_s14);
  assert property (@(posedge clk) u_gold.bypass_crystal_s14 == u_gate.bypass_crystal_s14);
  assert property (@(posedge clk) u_gold.read_s15 == u_gate.read_s15);
  assert property (@(posedge clk) u_gold.block_s15 == u_gate.block_s15);
  assert property (@(posedge clk) u_gold.crystal_s15 == u_gate.crystal_s15);
  assert property (@(posedge clk) u_gold.read_s16 == u_gate.read_s16);
  assert property (@(posedge clk) u_gold.block_s16 == u_gate.block_s16);
  assert property (@(posedge clk) u_gold.crystal_s16 == u_gate.crystal_s16);
  assert property (@(posedge clk) u_gold.access_issue_q == u_gate.access_issue_q);
  assert property (@(posedge clk) u_gold.access_capture_q == u_gate.access_capture_q);
  assert property (@(posedge clk) u_gold.access_write_q == u_gate.access_write_q);
  assert property (@(posedge clk) u_gold.access_done_q == u_gate.access_done_q);
  assert property (@(posedge clk) u_gold.access_req_q == u_gate.access_req_q);
  assert property (@(posedge clk) u_gold.access_word_q == u_gate.access_word_q);
  assert property (@(posedge clk) u_gold.position_write_q == u_gate.position_write_q);
  assert property (@(posedge clk) u_gold.calibration_write_q == u_gate.calibration_write_q);

  // A start comes only to an idle unit, and the access states are one-hot
  always_comb begin
    if (rst_n) begin
      assume (!ctrl_build_table_valid || !(u_gold.access_issue_q || u_gold.access_capture_q ||
          u_gold.access_write_q || u_gold.access_done_q));
    end
  end

  assert property (@(posedge clk) 3'(u_gold.access_issue_q) + 3'(u_gold.access_capture_q) +
      3'(u_gold.access_write_q) + 3'(u_gold.access_done_q) <= 3'd1);

  // A position write is the only request that reaches the write state
  assert property (@(posedge clk) !u_gold.access_write_q || u_gold.access_position);

endmodule
