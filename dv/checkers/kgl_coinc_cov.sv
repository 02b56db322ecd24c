// Test plan cover points of the delay line
module kgl_coinc_cov
  import kgl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             delayed_enable,
    input logic             delay_valid,
    input logic             delay_ready,
    input kgl_ring_single_t delay_single,
    input logic             delay_copy,
    input kgl_time_t        delay_stream_time,

    // Line model of the coincidence checker
    input logic      line_full,
    input kgl_time_t line_oldest
);

  logic      delay_sent;
  logic      original_out;
  kgl_time_t oldest_minus_single;
  logic      last_full_copy_q;
  kgl_time_t last_copy_time_q;
  kgl_time_t left_minus_single;

  assign delay_sent = delay_valid && delay_ready;
  assign original_out = delay_sent && !delay_copy && delayed_enable;
  assign oldest_minus_single = line_oldest - delay_single.time_stamp;
  assign left_minus_single = last_copy_time_q - delay_single.time_stamp;

  // Copy that left a full line just ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_full_copy_q <= 1'b0;
      last_copy_time_q <= '0;
    end else if (delay_sent) begin
      last_full_copy_q <= delay_copy && line_full;
      last_copy_time_q <= delay_stream_time;
    end
  end

  // Full line against a new single
  // A held copy is never before the single, so the case of one LSB before is
  // the copy that left the full line right ahead of it. The single then
  // finds 255 copies and is copied.
  c_delay_full_oldest_after :
  cover property (@(posedge clk) disable iff (!rst_n)
      original_out && line_full && oldest_minus_single == kgl_time_t'(1));
  c_delay_full_oldest_equal :
  cover property (@(posedge clk) disable iff (!rst_n)
      original_out && line_full && oldest_minus_single == '0);
  c_delay_full_oldest_before :
  cover property (@(posedge clk) disable iff (!rst_n)
      original_out && last_full_copy_q && left_minus_single == '1);

endmodule
