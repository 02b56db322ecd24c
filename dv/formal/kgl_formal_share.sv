// Legal sharing settings of four blocks, fixed for the whole proof
module kgl_formal_share
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS  = 4,
    parameter int unsigned MERGE_DEPTH = 4
) (
    input  logic                                  clk,
    output kgl_block_share_cfg_t [NUM_BLOCKS-1:0] share_cfg,
    output logic                 [           3:0] reserved_total
);

  // The settings are flops that only hold their value, so the solver picks
  // any initial value and keeps it for the whole trace. Tokens never refill,
  // which keeps the multipliers constant, so a bucket drops once its depth
  // is used up.
  logic [NUM_BLOCKS-1:0][1:0] reserved_setting;
  logic [NUM_BLOCKS-1:0][2:0] cap_setting;
  logic [NUM_BLOCKS-1:0][1:0] depth_setting;

  always_ff @(posedge clk) begin
    reserved_setting <= reserved_setting;
    cap_setting      <= cap_setting;
    depth_setting    <= depth_setting;
  end

  always_comb begin
    reserved_total = '0;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      share_cfg[b]             = '0;
      share_cfg[b].token_depth = TOKEN_DEPTH_W'(depth_setting[b]);
      share_cfg[b].reserved    = RESERVED_W'(reserved_setting[b]);
      share_cfg[b].cap         = CAP_W'(cap_setting[b]);
      reserved_total           = reserved_total + 4'(reserved_setting[b]);
    end
  end

  always @(posedge clk) begin
    assume (int'(reserved_total) <= int'(MERGE_DEPTH));
  end

endmodule
