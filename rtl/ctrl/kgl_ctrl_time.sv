// Time base, sync, merge horizon and frame timer.
// The phase steps every cycle and the 48-bit count steps when it wraps. A sync
// loads the count only while the run bit is clear and the chip is idle, and
// with the cascade on only while the peer reports idle as well. Frame
// boundaries and commit slots are flagged in the cycle after a count step.
// The next count and frame number also go to the read path, so a read shows
// the value standing in the cycle it completes.
module kgl_ctrl_time
  import kgl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sync,
    input logic regs_time_run,
    input logic status_time_idle,
    input logic casc_time_enable,
    input logic casc_time_peer_idle,
    input kgl_count_t regs_time_sync_value,
    input logic [31:0] regs_time_frame_period,

    output kgl_count_t time_count,
    output logic time_step,
    output kgl_count_t time_count_next,
    output kgl_count_t time_horizon,
    output logic time_sync_ignored,
    output logic time_casc_restart,
    output logic time_frame_boundary,
    output kgl_count_t time_frame_count,
    output logic [31:0] time_frame_number,
    output logic [31:0] time_frame_number_next,
    output logic time_commit_slot,
    output logic time_commit_window,
    output logic time_egress_apply
);

  logic [1:0] phase_q;
  kgl_count_t count_q;
  kgl_count_t count_next;
  kgl_count_t count_step_q;
  kgl_count_t horizon_q;
  logic sync_accept;
  logic sync_loaded_q;
  logic instant_end;

  logic run_prev_q;
  logic run_start;
  logic period_zero;
  logic frame_step;
  logic [31:0] steps_next_q;
  logic [31:0] steps_next;
  logic boundary_due;
  logic boundary_q;
  logic step_q;
  logic count_new_q;
  logic commit_slot;
  logic [2:0] window_left_q;
  logic [31:0] next_number_q;
  logic [31:0] number_base;
  logic [31:0] frame_number_q;
  logic [31:0] frame_number_next;

  assign sync_accept = sync && !regs_time_run && status_time_idle &&
      (!casc_time_enable || casc_time_peer_idle);
  assign instant_end = phase_q == 2'd3;

  // Phase and count
  always_comb begin
    count_next = count_q;
    if (sync_accept) begin
      count_next = regs_time_sync_value;
    end else if (instant_end) begin
      count_next = count_step_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (sync_accept) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (sync_accept || instant_end) begin
      count_q <= count_next;
    end
  end

  // The next count is ready long before the phase wraps, even after a sync
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_step_q <= '0;
      horizon_q <= '0;
    end else begin
      count_step_q <= count_q + 1'b1;
      horizon_q <= count_q - SAMPLE_COUNT_W'(MERGE_BOUND);
    end
  end

  // Frame timer. The step at the end of the first cycle of a run already
  // counts, so a run counts from the count of that cycle. FRAME_PERIOD is
  // compared unregistered, so a write is used from the next cycle like any
  // other register.
  assign run_start = regs_time_run && !run_prev_q;
  assign period_zero = regs_time_frame_period == '0;
  assign frame_step = regs_time_run && instant_end && !period_zero;
  assign steps_next = run_start ? 32'd1 : steps_next_q;
  assign number_base = run_start ? '0 : next_number_q;
  assign boundary_due = steps_next >= regs_time_frame_period;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_prev_q <= 1'b0;
    end else begin
      run_prev_q <= regs_time_run;
    end
  end

  // The first boundary of a run carries frame number 0
  always_comb begin
    frame_number_next = frame_number_q;
    if (frame_step && boundary_due) begin
      frame_number_next = number_base;
    end else if (run_start) begin
      frame_number_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      steps_next_q <= 32'd1;
      next_number_q <= '0;
      boundary_q <= 1'b0;
    end else begin
      boundary_q <= 1'b0;
      if (frame_step) begin
        if (boundary_due) begin
          steps_next_q <= 32'd1;
          next_number_q <= number_base + 32'd1;
          boundary_q <= 1'b1;
        end else begin
          steps_next_q  <= steps_next + 32'd1;
          next_number_q <= number_base;
        end
      end else if (run_start) begin
        steps_next_q  <= 32'd1;
        next_number_q <= '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_number_q <= '0;
    end else if (run_start || frame_step) begin
      frame_number_q <= frame_number_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 1'b0;
      count_new_q <= 1'b0;
      sync_loaded_q <= 1'b0;
    end else begin
      step_q <= instant_end && !sync_accept;
      count_new_q <= instant_end || sync_accept;
      sync_loaded_q <= sync_accept;
    end
  end

  assign time_count = count_q;
  assign time_step = count_new_q;
  assign time_count_next = count_next;
  assign time_horizon = horizon_q;
  assign time_sync_ignored = sync && !sync_accept;
  assign time_casc_restart = sync_loaded_q;
  assign time_frame_boundary = boundary_q;
  assign time_frame_count = count_q;
  assign time_frame_number = frame_number_q;
  assign time_frame_number_next = frame_number_next;

  // Commits start at a boundary, or at every count step without frames. The
  // offer stays open for one instant because each lane looks at it only in
  // its own step cycle, whose phase against the time base is arbitrary.
  assign commit_slot = step_q && (boundary_q || !regs_time_run || period_zero);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_left_q <= '0;
    end else if (commit_slot) begin
      window_left_q <= 3'(INSTANT_CYCLES - 1);
    end else if (window_left_q != '0) begin
      window_left_q <= window_left_q - 3'd1;
    end
  end

  assign time_commit_slot   = commit_slot;
  assign time_commit_window = commit_slot || window_left_q != '0;
  assign time_egress_apply  = boundary_q || !regs_time_run;

endmodule
