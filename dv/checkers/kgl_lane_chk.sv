// Assertions on the lane outputs
module kgl_lane_chk
  import kgl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input kgl_count_t ctrl_lane_time_count,
    input logic ctrl_lane_time_step,
    input logic lane_build_hit_valid,
    input kgl_hit_t lane_build_hit,
    input kgl_block_state_e lane_ctrl_state,
    input kgl_lane_events_t lane_ctrl_events,
    input logic lane_ctrl_commit_ack,
    input logic lane_ctrl_apply,
    input logic lane_ctrl_idle
);

  kgl_time_t last_time_q;
  logic last_valid_q;
  kgl_count_t count_q;
  logic count_valid_q;

  always_ff @(posedge clk) begin
    count_q <= ctrl_lane_time_count;
    count_valid_q <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (lane_build_hit_valid) begin
      last_valid_q <= 1'b1;
      last_time_q  <= lane_build_hit.time_stamp;
    end
  end

  // Known outputs after reset
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        lane_build_hit_valid,
        lane_ctrl_state,
        lane_ctrl_events,
        lane_ctrl_commit_ack,
        lane_ctrl_apply,
        lane_ctrl_idle
      }
  ));
  a_hit_known :
  assert property (@(posedge clk) disable iff (!rst_n) lane_build_hit_valid |-> !$isunknown(
      lane_build_hit
  ));

  // The step strobe marks every change of the count. A sync may load the
  // value the count already had, so a strobe without a change is legal.
  a_step_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_valid_q && (ctrl_lane_time_count != count_q) |-> ctrl_lane_time_step);
  a_step_strobe_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ctrl_lane_time_step));

  // Hits of one lane leave in strictly increasing time
  a_time_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_build_hit_valid && last_valid_q |-> time_before(
      last_time_q, lane_build_hit.time_stamp
  ));

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_state inside {BLOCK_DISABLED, BLOCK_IDLE, BLOCK_BUSY, BLOCK_DRAIN, BLOCK_SETTLE,
                              BLOCK_UNLOCKED});

  // Handshake pulses
  a_apply_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lane_ctrl_apply |=> !lane_ctrl_apply);
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_commit_ack |=> !lane_ctrl_commit_ack);
  a_apply_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_apply |-> lane_ctrl_state == BLOCK_DRAIN);

  // A commit is never taken in drain or settle
  a_ack_outside_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_commit_ack |-> !(lane_ctrl_state inside {BLOCK_DRAIN, BLOCK_SETTLE}));

  // A hit opens only where an arrival is counted
  a_open_is_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctrl_events.hit_opened |-> lane_ctrl_events.arrival);

endmodule
