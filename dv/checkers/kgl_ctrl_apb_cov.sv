// Test plan cover points of the APB slave: every pslverr case
module kgl_ctrl_apb_cov
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               decode_q,
    input logic               check_q,
    input logic               apb_pslverr,
    input logic               aligned,
    input logic               block_page,
    input logic [BLOCK_W-1:0] block_index,
    input logic               mapped_s2_q,
    input logic               write_q,
    input logic               read_only_s2_q,
    input logic [        3:0] strobe_q,
    input logic               coinc_bad,
    input logic               slack_bad,
    input logic               table_data_s2_q,
    input logic               table_bad,
    input logic               error_q,
    input logic               run_static_write_q
);

  logic check;

  assign check = check_q;

  c_error_misaligned :
  cover property (@(posedge clk) disable iff (!rst_n) decode_q && !aligned);
  c_error_block_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      decode_q && aligned && block_page && 32'(block_index) >= NUM_BLOCKS);
  c_error_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) check && !mapped_s2_q);
  c_error_read_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      check && mapped_s2_q && write_q && read_only_s2_q);
  c_error_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
      check && mapped_s2_q && write_q && !read_only_s2_q && strobe_q != 4'hF);
  c_error_coinc_setting :
  cover property (@(posedge clk) disable iff (!rst_n) check && coinc_bad);
  c_error_casc_slack :
  cover property (@(posedge clk) disable iff (!rst_n) check && slack_bad);
  c_error_table_range :
  cover property (@(posedge clk) disable iff (!rst_n) check && table_data_s2_q && table_bad);
  c_error_run_static :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr && !error_q && run_static_write_q);

endmodule
