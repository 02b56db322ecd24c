// Test plan cover points of the cascade port
// The module is bound into the send side, the receive side and the ring
// merge, and each bind ties the inputs of the other two to 0.
module kgl_cascade_cov
  import kgl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Send side
    input logic send_drop,
    input logic send_progress_start,
    input logic send_fifo_empty,

    // Receive side
    input logic                receive_split,
    input logic                receive_gap,
    input logic [CASC_SEQ_W:0] receive_lost,
    input logic                receive_full,

    // Ring merge
    input logic ring_late,
    input logic ring_timeout,
    input logic ring_remote_progress_valid,
    input logic ring_gap_merge,
    input logic ring_gap_expire,
    input logic ring_both_heads,
    input logic ring_equal_times,
    input logic ring_local_stalled
);

  logic split_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q <= 1'b0;
    end else begin
      split_q <= receive_split;
    end
  end

  // Send side
  c_send_drop :
  cover property (@(posedge clk) disable iff (!rst_n) send_drop);
  c_progress_passes_single :
  cover property (@(posedge clk) disable iff (!rst_n) send_progress_start && !send_fifo_empty);

  // Receive side
  // A lost run opens its gap in the cycle its count is given, which tells
  // it from a single dropped under SPLIT
  c_split_set :
  cover property (@(posedge clk) disable iff (!rst_n) receive_split && !split_q);
  c_lost_run :
  cover property (@(posedge clk) disable iff (!rst_n) receive_gap && receive_lost != '0);
  c_receive_full :
  cover property (@(posedge clk) disable iff (!rst_n) receive_full);

  // Ring merge
  // Right after ENABLE or a sync the time-out is trivial, so we ask for F
  // passing a Pr that was there
  c_late_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ring_late);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) ring_timeout && ring_remote_progress_valid);
  c_gap_full_merge :
  cover property (@(posedge clk) disable iff (!rst_n) ring_gap_merge);
  c_gap_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) ring_gap_expire);
  c_equal_heads :
  cover property (@(posedge clk) disable iff (!rst_n) ring_both_heads && ring_equal_times);
  c_hold_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_local_stalled);

endmodule
