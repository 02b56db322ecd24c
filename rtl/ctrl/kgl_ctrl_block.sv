// Registers and commit sequence of one block.
// Writes land in the shadow copy. A COMMIT bit is offered to the lane for one
// instant at each commit slot until the lane takes it, and the lane's apply at
// the end of drain copies the shadow, clamped to the legal ranges, into the
// active copy. Both an apply and a relock of the lane clear the block's
// admission. The egress weights follow the frame rule of the quanta instead.
module kgl_ctrl_block
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS  = 16,
    parameter int unsigned MERGE_DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input logic apb_block_write,
    input logic [5:0] apb_block_word,
    input logic [31:0] apb_block_wdata,
    output logic [31:0] block_apb_data,

    // Commit sequence
    input  logic regs_block_commit_set,
    input  logic time_block_commit_slot,
    input  logic time_block_commit_window,
    output logic ctrl_lane_commit,
    input  logic lane_ctrl_commit_ack,
    input  logic lane_ctrl_apply,
    output logic block_regs_commit_pending,
    output logic ctrl_admit_block_clear,
    input  logic time_block_egress_apply,

    // Lane status
    input kgl_block_state_e lane_ctrl_state,
    input logic [CHANNELS-1:0] lane_ctrl_stuck,
    input logic lane_ctrl_baseline_valid,

    // Active copies
    output kgl_lane_cfg_t ctrl_lane_cfg,
    output kgl_block_share_cfg_t block_share_cfg,
    output logic [COARSE_OFFSET_W-1:0] block_coarse_offset
);

  // Register words of the block, offset / 4
  localparam logic [5:0] WORD_BLK_CTRL = 6'd0;
  localparam logic [5:0] WORD_WINDOWS = 6'd1;
  localparam logic [5:0] WORD_CFT = 6'd2;
  localparam logic [5:0] WORD_HOLDOFF = 6'd3;
  localparam logic [5:0] WORD_BASELINE = 6'd4;
  localparam logic [5:0] WORD_ARRIVAL_THRESH = 6'd5;
  localparam logic [5:0] WORD_STUCK_LIMIT = 6'd6;
  localparam logic [5:0] WORD_TOKEN = 6'd7;
  localparam logic [5:0] WORD_BUFFER = 6'd8;
  localparam logic [5:0] WORD_COARSE_OFFSET = 6'd9;
  localparam logic [5:0] WORD_SNAPSHOT = 6'd10;
  localparam logic [5:0] WORD_WEIGHT = 6'd11;
  localparam logic [5:0] WORD_CHANNEL = 6'd12;
  localparam logic [5:0] WORD_INV_TAU1 = 6'd16;
  localparam logic [5:0] WORD_INV_TAU2 = 6'd20;
  localparam logic [5:0] WORD_THRESH = 6'd24;
  localparam logic [5:0] WORD_BLK_STATUS = 6'd28;

  // Legal ranges applied at the copy
  localparam int unsigned WINDOW_MIN = 2;
  localparam int unsigned WINDOW_MAX = 32;
  localparam int unsigned CFT_DELAY_MIN = 1;
  localparam int unsigned CFT_DELAY_MAX = 8;
  localparam int unsigned SNAP_WORDS_MAX = 32;

  // Reset values
  localparam logic [RESERVED_W-1:0] RESERVED_RESET = RESERVED_W'(MERGE_DEPTH / (2 * NUM_BLOCKS));
  localparam logic [CAP_W-1:0] CAP_RESET = CAP_W'(MERGE_DEPTH);

  // The relock clear waits until every single of a hit from before the lock
  // loss has passed the bucket, and comes long before the first hit of the
  // settle that follows can reach admission
  localparam int unsigned RELOCK_WAIT_W = 7;
  localparam logic [RELOCK_WAIT_W-1:0] RELOCK_WAIT = RELOCK_WAIT_W'(96);

  localparam kgl_channel_cfg_t CHANNEL_RESET = '{
      pedestal: '0,
      gain: GAIN_W'(16384),
      inv_tau1: '0,
      inv_tau2: '0,
      threshold: THRESHOLD_W'(20'h7FFFF)
  };

  localparam kgl_lane_cfg_t LANE_RESET = '{
      enable: 1'b0,
      double_mwd: 1'b0,
      pileup_reject: 1'b0,
      snapshot_enable: 1'b0,
      singles_enable: 1'b0,
      table_bypass: 1'b0,
      m1: WINDOW_W'(16),
      m2: WINDOW_W'(16),
      trap_length: WINDOW_W'(8),
      gap: GAP_W'(4),
      cft_delay: CFT_DELAY_W'(2),
      cft_fraction: CFT_FRACTION_W'(102),
      walk_shift: '0,
      holdoff: HOLDOFF_W'(24),
      baseline_log: BASELINE_LOG_W'(4),
      arrival_threshold: THRESHOLD_W'(20'h00400),
      stuck_limit: '0,
      snap_pre: SNAP_LEN_W'(4),
      snap_post: SNAP_LEN_W'(16),
      snap_prescale: '0,
      channel: {CHANNELS{CHANNEL_RESET}}
  };

  localparam kgl_block_share_cfg_t SHARE_RESET = '{
      token_rate: '0,
      token_depth: '0,
      reserved: RESERVED_RESET,
      cap: CAP_RESET,
      singles_weight: WEIGHT_W'(1),
      snapshot_weight: WEIGHT_W'(1)
  };

  kgl_lane_cfg_t shadow_lane_q;
  kgl_lane_cfg_t active_lane_q;
  kgl_lane_cfg_t clamped_lane;
  kgl_block_share_cfg_t shadow_share_q;
  logic [TOKEN_RATE_W-1:0] active_token_rate_q;
  logic [TOKEN_DEPTH_W-1:0] active_token_depth_q;
  logic [RESERVED_W-1:0] active_reserved_q;
  logic [CAP_W-1:0] active_cap_q;
  logic [WEIGHT_W-1:0] active_singles_weight_q;
  logic [WEIGHT_W-1:0] active_snapshot_weight_q;
  logic [COARSE_OFFSET_W-1:0] coarse_offset_q;

  logic pending_q;
  logic in_progress_q;
  logic commit_q;
  logic clear_q;
  logic copy;
  logic unlocked_q;
  logic relock;
  logic [RELOCK_WAIT_W-1:0] relock_wait_q;
  logic [1:0] channel_index;

  function automatic logic [WINDOW_W-1:0] clamp_window(input logic [WINDOW_W-1:0] value);
    if (value < WINDOW_W'(WINDOW_MIN)) begin
      return WINDOW_W'(WINDOW_MIN);
    end else if (value > WINDOW_W'(WINDOW_MAX)) begin
      return WINDOW_W'(WINDOW_MAX);
    end
    return value;
  endfunction

  // Shadow writes
  assign channel_index = apb_block_word[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_lane_q   <= LANE_RESET;
      shadow_share_q  <= SHARE_RESET;
      coarse_offset_q <= '0;
    end else if (apb_block_write) begin
      unique case (apb_block_word)
        WORD_BLK_CTRL: begin
          shadow_lane_q.enable <= apb_block_wdata[0];
          shadow_lane_q.double_mwd <= apb_block_wdata[1];
          shadow_lane_q.pileup_reject <= apb_block_wdata[2];
          shadow_lane_q.snapshot_enable <= apb_block_wdata[3];
          shadow_lane_q.singles_enable <= apb_block_wdata[4];
          shadow_lane_q.table_bypass <= apb_block_wdata[5];
        end
        WORD_WINDOWS: begin
          shadow_lane_q.m1 <= apb_block_wdata[5:0];
          shadow_lane_q.m2 <= apb_block_wdata[13:8];
          shadow_lane_q.trap_length <= apb_block_wdata[21:16];
          shadow_lane_q.gap <= apb_block_wdata[29:24];
        end
        WORD_CFT: begin
          shadow_lane_q.cft_delay <= apb_block_wdata[3:0];
          shadow_lane_q.cft_fraction <= apb_block_wdata[15:8];
          shadow_lane_q.walk_shift <= apb_block_wdata[20:16];
        end
        WORD_HOLDOFF: shadow_lane_q.holdoff <= apb_block_wdata[7:0];
        WORD_BASELINE: shadow_lane_q.baseline_log <= apb_block_wdata[2:0];
        WORD_ARRIVAL_THRESH: shadow_lane_q.arrival_threshold <= apb_block_wdata[19:0];
        WORD_STUCK_LIMIT: shadow_lane_q.stuck_limit <= apb_block_wdata[15:0];
        WORD_TOKEN: begin
          shadow_share_q.token_rate  <= apb_block_wdata[15:0];
          shadow_share_q.token_depth <= apb_block_wdata[23:16];
        end
        WORD_BUFFER: begin
          shadow_share_q.reserved <= apb_block_wdata[7:0];
          shadow_share_q.cap <= apb_block_wdata[25:16];
        end
        WORD_COARSE_OFFSET: coarse_offset_q <= apb_block_wdata[9:0];
        WORD_SNAPSHOT: begin
          shadow_lane_q.snap_pre <= apb_block_wdata[5:0];
          shadow_lane_q.snap_post <= apb_block_wdata[13:8];
          shadow_lane_q.snap_prescale <= apb_block_wdata[23:16];
        end
        WORD_WEIGHT: begin
          shadow_share_q.singles_weight  <= apb_block_wdata[7:0];
          shadow_share_q.snapshot_weight <= apb_block_wdata[15:8];
        end
        WORD_CHANNEL, WORD_CHANNEL + 6'd1, WORD_CHANNEL + 6'd2, WORD_CHANNEL + 6'd3: begin
          shadow_lane_q.channel[channel_index].pedestal <= apb_block_wdata[15:0];
          shadow_lane_q.channel[channel_index].gain <= apb_block_wdata[31:16];
        end
        WORD_INV_TAU1, WORD_INV_TAU1 + 6'd1, WORD_INV_TAU1 + 6'd2, WORD_INV_TAU1 + 6'd3: begin
          shadow_lane_q.channel[channel_index].inv_tau1 <= apb_block_wdata[15:0];
        end
        WORD_INV_TAU2, WORD_INV_TAU2 + 6'd1, WORD_INV_TAU2 + 6'd2, WORD_INV_TAU2 + 6'd3: begin
          shadow_lane_q.channel[channel_index].inv_tau2 <= apb_block_wdata[15:0];
        end
        WORD_THRESH, WORD_THRESH + 6'd1, WORD_THRESH + 6'd2, WORD_THRESH + 6'd3: begin
          shadow_lane_q.channel[channel_index].threshold <= apb_block_wdata[19:0];
        end
        default: ;
      endcase
    end
  end

  // Shadow reads
  always_comb begin
    block_apb_data = '0;
    unique case (apb_block_word)
      WORD_BLK_CTRL: begin
        block_apb_data[5:0] = {
          shadow_lane_q.table_bypass,
          shadow_lane_q.singles_enable,
          shadow_lane_q.snapshot_enable,
          shadow_lane_q.pileup_reject,
          shadow_lane_q.double_mwd,
          shadow_lane_q.enable
        };
      end
      WORD_WINDOWS: begin
        block_apb_data[5:0]   = shadow_lane_q.m1;
        block_apb_data[13:8]  = shadow_lane_q.m2;
        block_apb_data[21:16] = shadow_lane_q.trap_length;
        block_apb_data[29:24] = shadow_lane_q.gap;
      end
      WORD_CFT: begin
        block_apb_data[3:0]   = shadow_lane_q.cft_delay;
        block_apb_data[15:8]  = shadow_lane_q.cft_fraction;
        block_apb_data[20:16] = shadow_lane_q.walk_shift;
      end
      WORD_HOLDOFF: block_apb_data[7:0] = shadow_lane_q.holdoff;
      WORD_BASELINE: block_apb_data[2:0] = shadow_lane_q.baseline_log;
      WORD_ARRIVAL_THRESH: block_apb_data[19:0] = shadow_lane_q.arrival_threshold;
      WORD_STUCK_LIMIT: block_apb_data[15:0] = shadow_lane_q.stuck_limit;
      WORD_TOKEN: begin
        block_apb_data[15:0]  = shadow_share_q.token_rate;
        block_apb_data[23:16] = shadow_share_q.token_depth;
      end
      WORD_BUFFER: begin
        block_apb_data[7:0]   = shadow_share_q.reserved;
        block_apb_data[25:16] = shadow_share_q.cap;
      end
      WORD_COARSE_OFFSET: block_apb_data[9:0] = coarse_offset_q;
      WORD_SNAPSHOT: begin
        block_apb_data[5:0]   = shadow_lane_q.snap_pre;
        block_apb_data[13:8]  = shadow_lane_q.snap_post;
        block_apb_data[23:16] = shadow_lane_q.snap_prescale;
      end
      WORD_WEIGHT: begin
        block_apb_data[7:0]  = shadow_share_q.singles_weight;
        block_apb_data[15:8] = shadow_share_q.snapshot_weight;
      end
      WORD_CHANNEL, WORD_CHANNEL + 6'd1, WORD_CHANNEL + 6'd2, WORD_CHANNEL + 6'd3: begin
        block_apb_data[15:0]  = shadow_lane_q.channel[channel_index].pedestal;
        block_apb_data[31:16] = shadow_lane_q.channel[channel_index].gain;
      end
      WORD_INV_TAU1, WORD_INV_TAU1 + 6'd1, WORD_INV_TAU1 + 6'd2, WORD_INV_TAU1 + 6'd3: begin
        block_apb_data[15:0] = shadow_lane_q.channel[channel_index].inv_tau1;
      end
      WORD_INV_TAU2, WORD_INV_TAU2 + 6'd1, WORD_INV_TAU2 + 6'd2, WORD_INV_TAU2 + 6'd3: begin
        block_apb_data[15:0] = shadow_lane_q.channel[channel_index].inv_tau2;
      end
      WORD_THRESH, WORD_THRESH + 6'd1, WORD_THRESH + 6'd2, WORD_THRESH + 6'd3: begin
        block_apb_data[19:0] = shadow_lane_q.channel[channel_index].threshold;
      end
      WORD_BLK_STATUS: begin
        block_apb_data[2:0] = lane_ctrl_state;
        block_apb_data[7:4] = lane_ctrl_stuck;
        block_apb_data[8]   = pending_q || in_progress_q;
        block_apb_data[9]   = lane_ctrl_baseline_valid;
      end
      default: ;
    endcase
  end

  // Commit handshake, a new COMMIT write wins over the lane taking the old one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      in_progress_q <= 1'b0;
      commit_q <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      if (regs_block_commit_set) begin
        pending_q <= 1'b1;
      end else if (lane_ctrl_commit_ack) begin
        pending_q <= 1'b0;
      end
      if (lane_ctrl_commit_ack) begin
        in_progress_q <= 1'b1;
      end else if (lane_ctrl_apply) begin
        in_progress_q <= 1'b0;
      end

      // The offer opens only at a slot. A commit written inside an open window
      // waits for the next slot, because the lane dates the offer by the last
      // count step.
      commit_q <= pending_q && !lane_ctrl_commit_ack &&
          (time_block_commit_slot || (commit_q && time_block_commit_window));
      clear_q <= lane_ctrl_apply || (relock_wait_q == RELOCK_WAIT_W'(1));
    end
  end

  // Relock clear, at a change from unlocked to settle. A relock inside a drain
  // shows drain throughout, and the apply at its end clears admission instead.
  assign relock = unlocked_q && (lane_ctrl_state == BLOCK_SETTLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlocked_q <= 1'b0;
      relock_wait_q <= '0;
    end else begin
      unlocked_q <= lane_ctrl_state == BLOCK_UNLOCKED;
      if (relock) begin
        relock_wait_q <= RELOCK_WAIT;
      end else if (relock_wait_q != '0) begin
        relock_wait_q <= relock_wait_q - 1'b1;
      end
    end
  end

  assign copy = lane_ctrl_apply && in_progress_q;

  always_comb begin
    logic [SNAP_LEN_W:0] pre;
    logic [SNAP_LEN_W:0] post;
    clamped_lane = shadow_lane_q;
    clamped_lane.m1 = clamp_window(shadow_lane_q.m1);
    clamped_lane.m2 = clamp_window(shadow_lane_q.m2);
    clamped_lane.trap_length = clamp_window(shadow_lane_q.trap_length);
    if (shadow_lane_q.cft_delay < CFT_DELAY_W'(CFT_DELAY_MIN)) begin
      clamped_lane.cft_delay = CFT_DELAY_W'(CFT_DELAY_MIN);
    end else if (shadow_lane_q.cft_delay > CFT_DELAY_W'(CFT_DELAY_MAX)) begin
      clamped_lane.cft_delay = CFT_DELAY_W'(CFT_DELAY_MAX);
    end

    // PRE + POST is cut to 32 from POST, and an empty snapshot gets one POST word
    pre  = {1'b0, shadow_lane_q.snap_pre};
    post = {1'b0, shadow_lane_q.snap_post};
    if (pre > (SNAP_LEN_W + 1)'(SNAP_WORDS_MAX)) begin
      pre = (SNAP_LEN_W + 1)'(SNAP_WORDS_MAX);
    end
    if (pre + post > (SNAP_LEN_W + 1)'(SNAP_WORDS_MAX)) begin
      post = (SNAP_LEN_W + 1)'(SNAP_WORDS_MAX) - pre;
    end else if (pre + post == '0) begin
      post = (SNAP_LEN_W + 1)'(1);
    end
    clamped_lane.snap_pre  = pre[SNAP_LEN_W-1:0];
    clamped_lane.snap_post = post[SNAP_LEN_W-1:0];
  end

  // Active copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_lane_q <= LANE_RESET;
      active_token_rate_q <= SHARE_RESET.token_rate;
      active_token_depth_q <= SHARE_RESET.token_depth;
      active_reserved_q <= SHARE_RESET.reserved;
      active_cap_q <= SHARE_RESET.cap;
    end else if (copy) begin
      active_lane_q <= clamped_lane;
      active_token_rate_q <= shadow_share_q.token_rate;
      active_token_depth_q <= shadow_share_q.token_depth;
      active_reserved_q <= shadow_share_q.reserved;
      active_cap_q <= shadow_share_q.cap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_singles_weight_q  <= SHARE_RESET.singles_weight;
      active_snapshot_weight_q <= SHARE_RESET.snapshot_weight;
    end else if (time_block_egress_apply) begin
      active_singles_weight_q  <= shadow_share_q.singles_weight;
      active_snapshot_weight_q <= shadow_share_q.snapshot_weight;
    end
  end

  assign block_share_cfg = '{
          token_rate: active_token_rate_q,
          token_depth: active_token_depth_q,
          reserved: active_reserved_q,
          cap: active_cap_q,
          singles_weight: active_singles_weight_q,
          snapshot_weight: active_snapshot_weight_q
      };

  assign ctrl_lane_commit = commit_q;
  assign block_regs_commit_pending = pending_q || in_progress_q;
  assign ctrl_admit_block_clear = clear_q;
  assign ctrl_lane_cfg = active_lane_q;
  assign block_coarse_offset = coarse_offset_q;

endmodule
