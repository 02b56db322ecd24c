// Order of the ring stream into the coincidence unit, bound into kgl_top
module kgl_ring_order_chk
  import kgl_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             restart,
    input logic             ring_enable,
    input logic             casc_coinc_single_valid,
    input kgl_ring_single_t casc_coinc_single,
    input logic             coinc_casc_single_ready,
    input kgl_time_t        casc_coinc_progress
);

  localparam int MESSAGE_LIMIT = 10;

  // After a sync the progress of the old time base can still be on its way
  // for a few cycles, so the progress check starts again after this many
  localparam int RESTART_CYCLES = 64;

  int               errors = 0;
  longint unsigned  singles = 0;
  longint unsigned  progress_steps_back = 0;
  int               restart_left;

  // Highest ring progress of earlier cycles and the last single taken
  logic             progress_known;
  kgl_time_t        progress_high;
  logic             single_known;
  kgl_time_t        last_time;
  logic [RING_BLOCK_W-1:0] last_block;
  logic             enable_seen;

  logic             take;
  kgl_time_t        above_progress;
  kgl_time_t        after_last;
  logic             single_above;
  logic             single_in_order;
  kgl_time_t        progress_ahead;

  // Times are compared on their difference, which wraps
  assign take = casc_coinc_single_valid && coinc_casc_single_ready;
  assign above_progress = casc_coinc_single.time_stamp - progress_high;
  assign after_last = casc_coinc_single.time_stamp - last_time;
  assign single_above = !progress_known || (above_progress != '0 && !above_progress[TIME_W-1]);
  assign single_in_order = !single_known || (after_last != '0 && !after_last[TIME_W-1]) ||
      (after_last == '0 && casc_coinc_single.block > last_block);
  assign progress_ahead = casc_coinc_progress - progress_high;

  function automatic void report(input string text);
    errors++;
    if (errors <= MESSAGE_LIMIT) begin
      $display("error: %m: time %0t: %s", $time, text);
    end
  endfunction

  // A sync or a change of ENABLE starts the order again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_known <= 1'b0;
      progress_high  <= '0;
      single_known   <= 1'b0;
      last_time      <= '0;
      last_block     <= '0;
      enable_seen    <= 1'b0;
      restart_left   <= RESTART_CYCLES;
    end else if (restart || ring_enable != enable_seen) begin
      progress_known <= 1'b0;
      single_known   <= 1'b0;
      enable_seen    <= ring_enable;
      restart_left   <= RESTART_CYCLES;
    end else begin
      if (restart_left > 0) begin
        restart_left <= restart_left - 1;
      end else begin
        if (!progress_known || progress_ahead[TIME_W-1] == 1'b0) begin
          progress_high <= casc_coinc_progress;
        end else begin
          progress_steps_back++;
        end
        progress_known <= 1'b1;
      end
      if (take) begin
        singles++;
        single_known <= 1'b1;
        last_time    <= casc_coinc_single.time_stamp;
        last_block   <= casc_coinc_single.block;
      end
    end
  end

  property single_above_progress;
    @(posedge clk) disable iff (!rst_n) take && !restart && ring_enable == enable_seen |-> single_above;
  endproperty

  property stream_in_order;
    @(posedge clk) disable iff (!rst_n) take && !restart && ring_enable == enable_seen |-> single_in_order;
  endproperty

  a_single_above_progress :
  assert property (single_above_progress)
  else
    report($sformatf("single of block %0d at %0h not above the ring progress %0h",
                     casc_coinc_single.block, casc_coinc_single.time_stamp, progress_high));

  a_stream_in_order :
  assert property (stream_in_order)
  else
    report($sformatf("single of block %0d at %0h after block %0d at %0h",
                     casc_coinc_single.block, casc_coinc_single.time_stamp, last_block, last_time));

  // A test that does not read the count still fails on a violation
  final begin
    if (errors != 0) begin
      $display("FAIL %m: %0d ring stream order violations", errors);
    end
  end

endmodule

bind kgl_top kgl_ring_order_chk u_ring_order_chk (
    .clk                    (clk),
    .rst_n                  (u_coinc.rst_n),
    .restart                (ctrl_casc_restart),
    .ring_enable            (u_coinc.ctrl_coinc_cfg.ring_enable),
    .casc_coinc_single_valid(u_coinc.casc_coinc_single_valid),
    .casc_coinc_single      (u_coinc.casc_coinc_single),
    .coinc_casc_single_ready(u_coinc.coinc_casc_single_ready),
    .casc_coinc_progress    (u_coinc.casc_coinc_progress)
);
