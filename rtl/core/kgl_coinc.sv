// Prompt and delayed coincidence sorter
// Every merged single goes to the prompt window and to the delay unit in the
// same cycle, and the delay unit feeds the delayed window with the originals
// merged with their delayed copies. Both windows are the same processor. A
// full egress queue stops a window, which stops the input and so the merge.
module kgl_coinc
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    input kgl_coinc_cfg_t ctrl_coinc_cfg,
    input logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] ctrl_coinc_pair_map,

    // Merged singles and merge progress
    input logic merge_coinc_single_valid,
    input kgl_single_t merge_coinc_single,
    output logic coinc_merge_single_ready,
    input kgl_time_t merge_coinc_progress,

    // Records to the egress queues
    output logic coinc_egress_prompt_valid,
    output kgl_coinc_t coinc_egress_prompt,
    input logic egress_coinc_prompt_ready,
    output logic coinc_egress_delayed_valid,
    output kgl_coinc_t coinc_egress_delayed,
    input logic egress_coinc_delayed_ready,

    output kgl_coinc_events_t coinc_ctrl_events,
    output logic coinc_ctrl_idle
);

  localparam int unsigned OWED_W = 4;

  // Settings, registered before they fan out
  kgl_coinc_cfg_t                                  cfg_q;
  logic           [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] pair_map_q;
  kgl_time_t                                       delay_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q        <= '0;
      pair_map_q   <= '0;
      delay_time_q <= '0;
    end else begin
      cfg_q        <= ctrl_coinc_cfg;
      pair_map_q   <= ctrl_coinc_pair_map;
      delay_time_q <= kgl_time_t'({cfg_q.delay, FRACTION_W'(0)});
    end
  end

  // Input split, both sides take the single in the same cycle
  logic prompt_in_ready;
  logic delay_in_ready;
  logic split_valid;

  assign coinc_merge_single_ready = prompt_in_ready && delay_in_ready;
  assign split_valid = merge_coinc_single_valid && coinc_merge_single_ready;

  // Prompt window
  logic prompt_killed;
  logic prompt_overflow;
  logic prompt_idle;

  kgl_coinc_window #(
      .NUM_BLOCKS(NUM_BLOCKS),
      .DELAYED   (1'b0)
  ) u_prompt (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (cfg_q.prompt_enable),
      .policy        (cfg_q.policy),
      .window        (cfg_q.window),
      .energy_low    (cfg_q.energy_low),
      .energy_high   (cfg_q.energy_high),
      .pair_map      (pair_map_q),
      .in_valid      (split_valid),
      .in_ready      (prompt_in_ready),
      .in_single     (merge_coinc_single),
      .in_copy       (1'b0),
      .in_time       (merge_coinc_single.time_stamp),
      .in_progress   (merge_coinc_progress),
      .out_valid     (coinc_egress_prompt_valid),
      .out_ready     (egress_coinc_prompt_ready),
      .out_record    (coinc_egress_prompt),
      .event_killed  (prompt_killed),
      .event_overflow(prompt_overflow),
      .idle          (prompt_idle)
  );

  // Delay line and delayed window
  logic        delayed_valid;
  logic        delayed_ready;
  kgl_single_t delayed_single;
  logic        delayed_copy;
  kgl_time_t   delayed_time;
  kgl_time_t   delayed_progress;
  logic        delay_drop;
  logic        delay_idle;
  logic        delayed_killed;
  logic        delayed_overflow;
  logic        delayed_idle;

  kgl_coinc_delay u_delay (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (cfg_q.delayed_enable),
      .delay_time  (delay_time_q),
      .in_valid    (split_valid),
      .in_ready    (delay_in_ready),
      .in_single   (merge_coinc_single),
      .in_progress (merge_coinc_progress),
      .out_valid   (delayed_valid),
      .out_ready   (delayed_ready),
      .out_single  (delayed_single),
      .out_copy    (delayed_copy),
      .out_time    (delayed_time),
      .out_progress(delayed_progress),
      .event_drop  (delay_drop),
      .idle        (delay_idle)
  );

  kgl_coinc_window #(
      .NUM_BLOCKS(NUM_BLOCKS),
      .DELAYED   (1'b1)
  ) u_delayed (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (cfg_q.delayed_enable),
      .policy        (cfg_q.policy),
      .window        (cfg_q.window),
      .energy_low    (cfg_q.energy_low),
      .energy_high   (cfg_q.energy_high),
      .pair_map      (pair_map_q),
      .in_valid      (delayed_valid),
      .in_ready      (delayed_ready),
      .in_single     (delayed_single),
      .in_copy       (delayed_copy),
      .in_time       (delayed_time),
      .in_progress   (delayed_progress),
      .out_valid     (coinc_egress_delayed_valid),
      .out_ready     (egress_coinc_delayed_ready),
      .out_record    (coinc_egress_delayed),
      .event_killed  (delayed_killed),
      .event_overflow(delayed_overflow),
      .idle          (delayed_idle)
  );

  // Counter strobes
  // The event record has one overflow bit for both windows. When both
  // overflow in one cycle the second is owed and sent in a later cycle.
  logic [OWED_W-1:0] owed_q;
  logic              overflow_now;

  assign overflow_now = prompt_overflow || delayed_overflow || (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(prompt_overflow) + OWED_W'(delayed_overflow) -
          OWED_W'(overflow_now);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coinc_ctrl_events <= '0;
    end else begin
      coinc_ctrl_events.prompt          <= coinc_egress_prompt_valid && egress_coinc_prompt_ready;
      coinc_ctrl_events.delayed         <= coinc_egress_delayed_valid && egress_coinc_delayed_ready;
      coinc_ctrl_events.killed          <= 2'(prompt_killed) + 2'(delayed_killed);
      coinc_ctrl_events.window_overflow <= overflow_now;
      coinc_ctrl_events.delay_drop      <= delay_drop;
    end
  end

  // Idle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coinc_ctrl_idle <= 1'b1;
    end else begin
      coinc_ctrl_idle <= prompt_idle && delay_idle && delayed_idle && (owed_q == '0);
    end
  end

endmodule
