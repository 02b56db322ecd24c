// Snapshot ring, copy engine and packet buffer of one lane.
// The raw codes of every instant go into a 256-word ring addressed by the
// instant number, so the ring always holds the last 256 instants. A hit that
// leaves the lane and passes the prescaler copies its window of instants into
// the packet buffer, one word per cycle, once the last instant of the window
// is in the ring. The egress reads the buffer by address and pops the
// descriptor of the oldest region.
module kgl_snapshot
  import kgl_pkg::*;
  import kgl_lane_pkg::*;
#(
    parameter int unsigned SAMPLE_WIDTH = 14
) (
    input logic clk,
    input logic rst_n,

    // ADC lane and time base, as the ingress receives them
    input logic [SAMPLE_WIDTH-1:0] lane_sample,
    input logic [1:0] lane_tag,
    input logic lane_valid,
    input kgl_count_t ctrl_lane_time_count,

    // Configuration
    input kgl_lane_cfg_t ctrl_lane_cfg,
    input logic ctrl_lane_snapshot_enable,

    // Instants from the ingress, hits from the hit detector
    input kgl_lane_token_t ingress_mwd_token_s4,
    input logic hitdet_cft_search_start,
    input logic [SEQ_W-1:0] hitdet_cft_search_seq,
    input kgl_block_state_e lane_ctrl_state,
    input logic lane_build_hit_valid,

    // Counter strobe
    output logic snapshot_ctrl_drop,

    // Packet buffer read side
    output logic lane_egress_snap_valid,
    output kgl_snap_desc_t lane_egress_snap_desc,
    input logic egress_lane_snap_pop,
    input logic egress_lane_snap_read,
    input logic [SNAP_ADDR_W-1:0] egress_lane_snap_address,
    output logic [63:0] lane_egress_snap_data
);

  localparam int unsigned CODE_W = 16;
  localparam int unsigned WORD_W = CHANNELS * CODE_W;
  localparam int unsigned RING_DEPTH = 2 ** SEQ_W;
  localparam int unsigned TRIGGER_W = 40;
  localparam int unsigned SNAP_WORDS_MAX = 32;
  localparam int unsigned SPACE_W = SNAP_ADDR_W + 1;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Channel 3 of instant n is written in cycle t0(n) + 7. A hit whose last
  // busy instant is n leaves on lane_build_hit_valid 10 cycles after the
  // block step of n, so a clear seen at the ring is delayed by the difference
  // to reach the prescaler in the same order as the hits.
  localparam int unsigned RING_WRITE_CYCLE = CHANNELS - 1 + 4;
  localparam int unsigned HIT_LEAVE_CYCLES = 10;
  localparam int unsigned CLEAR_DELAY = BLOCK_STAGE - RING_WRITE_CYCLE + HIT_LEAVE_CYCLES;
  localparam int unsigned CLEAR_DELAY_W = $clog2(CLEAR_DELAY + 1);

  // Window of one hit, followed until its copy starts
  typedef struct packed {
    logic [SEQ_W-1:0] arrival;
    logic [TRIGGER_W-1:0] trigger_count;
    logic [SNAP_LEN_W-1:0] pre;
    logic [SNAP_LEN_W-1:0] length;
    logic [SNAP_LEN_W-1:0] remaining;
    logic broken;
  } window_t;

  // Descriptor queue entry, the address follows from the previous regions
  typedef struct packed {
    logic [SNAP_LEN_W-1:0] length;
    logic [SNAP_LEN_W-1:0] pre;
    logic [TRIGGER_W-1:0]  trigger_count;
  } entry_t;

  // A clear or a lost lock before the last instant is written breaks it
  function automatic window_t window_step(input window_t window, input logic write,
                                          input logic fresh, input logic marker);
    window_t next;
    next = window;
    if (window.remaining != '0) begin
      if (marker || (write && fresh)) begin
        next.broken = 1'b1;
      end
      if (write) begin
        next.remaining = window.remaining - 1'b1;
      end
    end
    return next;
  endfunction

  // Ring side
  kgl_lane_token_t token_s4;
  logic [SAMPLE_WIDTH-1:0] raw_s1;
  logic [SAMPLE_WIDTH-1:0] raw_s2;
  logic [SAMPLE_WIDTH-1:0] raw_s3;
  logic [SAMPLE_WIDTH-1:0] raw_s4;
  logic [SAMPLE_WIDTH-1:0] gather_q[CHANNELS-1];
  logic [CHANNELS-1:0][CODE_W-1:0] ring_word_s4;
  logic sample_s4;
  logic instant_start_s4;
  logic ring_write_s4;
  logic fresh_s4;
  logic marker_s4;
  logic [SEQ_W-1:0] newest_seq_q;
  logic [AGE_W-1:0] newest_age_q;
  logic [TRIGGER_W-1:0] tag0_count_q;
  logic [TRIGGER_W-1:0] trigger_ring_q[TS_RING_DEPTH];
  logic [SAMPLE_COUNT_W-TRIGGER_W-1:0] count_top_unused;

  // Window lengths
  logic [SNAP_LEN_W:0] cfg_pre;
  logic [SNAP_LEN_W:0] cfg_post;
  logic [SNAP_LEN_W-1:0] cfg_pre_q;
  logic [SNAP_LEN_W-1:0] cfg_post_q;
  logic [SNAP_LEN_W-1:0] cfg_length_q;

  // Hit windows
  logic [SEQ_W-1:0] open_distance;
  logic [SPACE_W-1:0] open_written;
  logic open_age_known;
  logic [AGE_W-1:0] open_age;
  window_t open_start;
  window_t open_q;
  window_t leaving_q;
  logic busy_q;
  logic hit_ended;

  // Prescaler and request
  logic [CLEAR_DELAY_W-1:0] clear_delay_q;
  logic clear_due;
  logic [PRESCALE_W-1:0] prescale_q;
  logic [PRESCALE_W-1:0] prescale_base;
  logic [PRESCALE_W-1:0] prescale_next;
  logic prescale_take;
  logic hit_offered;
  logic request_new;
  logic requested_q;
  logic window_complete;
  logic resolve;
  logic room;
  logic copy_start;
  logic drop;

  // Copy engine and packet buffer space
  logic [SNAP_LEN_W-1:0] copy_left_q;
  logic [SEQ_W-1:0] copy_source_q;
  logic copy_read;
  logic copy_write_q;
  logic copy_busy;
  logic [WORD_W-1:0] ring_read_data;
  logic [SNAP_ADDR_W-1:0] fill_q;
  logic [SNAP_ADDR_W-1:0] head_q;
  logic [SPACE_W-1:0] free_q;
  logic [SPACE_W-1:0] free_taken;
  logic [SPACE_W-1:0] free_returned;

  // Descriptor queue
  entry_t queue_in;
  entry_t queue_head;
  logic queue_ready;
  logic queue_valid;
  logic queue_pop;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic queue_full_unused;
  logic queue_empty_unused;

  kgl_lane_cfg_t cfg_unused;
  kgl_lane_token_t token_unused;

  // Raw codes, delayed to the ingress token at stage 4
  always_ff @(posedge clk) begin
    raw_s1 <= lane_sample;
    raw_s2 <= raw_s1;
    raw_s3 <= raw_s2;
    raw_s4 <= raw_s3;
  end

  assign token_s4 = ingress_mwd_token_s4;
  assign sample_s4 = token_s4.kind == TOKEN_SAMPLE;
  assign instant_start_s4 = sample_s4 && (token_s4.channel == '0);
  assign ring_write_s4 = sample_s4 && (token_s4.channel == CHANNEL_W'(CHANNELS - 1));
  assign fresh_s4 = token_s4.age == '0;
  assign marker_s4 = (token_s4.kind == TOKEN_ERROR) || (token_s4.kind == TOKEN_UNLOCK) ||
      (token_s4.kind == TOKEN_DISABLE);

  // Gather channels 0 to 2, write the word with channel 3
  always_ff @(posedge clk) begin
    if (sample_s4 && !ring_write_s4) begin
      gather_q[token_s4.channel] <= raw_s4;
    end
  end

  always_comb begin
    for (int channel = 0; channel < int'(CHANNELS) - 1; channel++) begin
      ring_word_s4[channel] = CODE_W'(gather_q[channel]);
    end
    ring_word_s4[CHANNELS-1] = CODE_W'(raw_s4);
  end

  kgl_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(WORD_W)
  ) u_ring (
      .clk    (clk),
      .wr_en  (ring_write_s4),
      .wr_addr(token_s4.seq),
      .wr_data(ring_word_s4),
      .rd_en  (copy_read),
      .rd_addr(copy_source_q),
      .rd_data(ring_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_seq_q <= '0;
      newest_age_q <= '0;
    end else if (ring_write_s4) begin
      newest_seq_q <= token_s4.seq;
      newest_age_q <= token_s4.age;
    end
  end

  // The count is caught at every valid tag-0 sample. Another tag 0 before the
  // instant reaches stage 4 is a tag error or meets a clear, and either drops
  // the instant, so every instant that completes stores its own TS.
  always_ff @(posedge clk) begin
    if (lane_valid && (lane_tag == '0)) begin
      tag0_count_q <= ctrl_lane_time_count[TRIGGER_W-1:0];
    end
    if (instant_start_s4) begin
      trigger_ring_q[token_s4.seq[TS_RING_W-1:0]] <= tag0_count_q;
    end
  end

  // Window lengths: PRE is cut to 32, then POST to leave 1 to 32 words
  always_comb begin
    cfg_pre  = {1'b0, ctrl_lane_cfg.snap_pre};
    cfg_post = {1'b0, ctrl_lane_cfg.snap_post};
    if (cfg_pre > (SNAP_LEN_W + 1)'(SNAP_WORDS_MAX)) begin
      cfg_pre = (SNAP_LEN_W + 1)'(SNAP_WORDS_MAX);
    end
    if (cfg_pre + cfg_post > (SNAP_LEN_W + 1)'(SNAP_WORDS_MAX)) begin
      cfg_post = (SNAP_LEN_W + 1)'(SNAP_WORDS_MAX) - cfg_pre;
    end else if (cfg_pre + cfg_post == '0) begin
      cfg_post = (SNAP_LEN_W + 1)'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_pre_q <= '0;
      cfg_post_q <= '0;
      cfg_length_q <= '0;
    end else begin
      cfg_pre_q <= cfg_pre[SNAP_LEN_W-1:0];
      cfg_post_q <= cfg_post[SNAP_LEN_W-1:0];
      cfg_length_q <= SNAP_LEN_W'(cfg_pre + cfg_post);
    end
  end

  // Window of a new hit. Instants a to the newest one are already in the
  // ring, and the age of a tells whether a clear came within PRE before it.
  assign open_distance = newest_seq_q - hitdet_cft_search_seq;
  assign open_written = SPACE_W'(open_distance) + 1'b1;
  assign open_age_known = SEQ_W'(newest_age_q) >= open_distance;
  assign open_age = newest_age_q - open_distance[AGE_W-1:0];

  always_comb begin
    open_start = '{
        arrival: hitdet_cft_search_seq,
        trigger_count: trigger_ring_q[hitdet_cft_search_seq[TS_RING_W-1:0]],
        pre: cfg_pre_q,
        length: cfg_length_q,
        remaining: '0,
        broken: !open_age_known || (AGE_W'(cfg_pre_q) > open_age)
    };
    if (SPACE_W'(cfg_post_q) > open_written) begin
      open_start.remaining = cfg_post_q - open_written[SNAP_LEN_W-1:0];
    end
  end

  // The open hit's window moves on when the block leaves busy, because the
  // next hit can open before this one is on lane_build_hit_valid.
  assign hit_ended = busy_q && (lane_ctrl_state != BLOCK_BUSY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      open_q <= '0;
      leaving_q <= '0;
    end else begin
      busy_q <= lane_ctrl_state == BLOCK_BUSY;
      open_q <= window_step(
          hitdet_cft_search_start ? open_start : open_q, ring_write_s4, fresh_s4, marker_s4
      );
      leaving_q <= window_step(hit_ended ? open_q : leaving_q, ring_write_s4, fresh_s4, marker_s4);
    end
  end

  // Prescaler
  assign clear_due = clear_delay_q == CLEAR_DELAY_W'(1);
  assign hit_offered = lane_build_hit_valid && ctrl_lane_cfg.snapshot_enable &&
      ctrl_lane_snapshot_enable;
  assign prescale_base = clear_due ? '0 : prescale_q;
  assign prescale_next = prescale_base + 1'b1;
  assign prescale_take = (ctrl_lane_cfg.snap_prescale <= PRESCALE_W'(1)) ||
      (prescale_next >= ctrl_lane_cfg.snap_prescale);
  assign request_new = hit_offered && prescale_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_delay_q <= '0;
      prescale_q <= '0;
    end else begin
      if (ring_write_s4 && fresh_s4) begin
        clear_delay_q <= CLEAR_DELAY_W'(CLEAR_DELAY);
      end else if (clear_delay_q != '0) begin
        clear_delay_q <= clear_delay_q - 1'b1;
      end
      if (hit_offered) begin
        prescale_q <= prescale_take ? '0 : prescale_next;
      end else if (clear_due) begin
        prescale_q <= '0;
      end
    end
  end

  // Copy or drop once the window is complete or broken
  assign window_complete = leaving_q.broken || (leaving_q.remaining == '0);
  assign resolve = requested_q && window_complete && !copy_busy;
  assign room = (free_q >= SPACE_W'(leaving_q.length)) && queue_ready;
  assign copy_start = resolve && !leaving_q.broken && room;
  assign drop = resolve && !copy_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q <= 1'b0;
      snapshot_ctrl_drop <= 1'b0;
    end else begin
      if (request_new) begin
        requested_q <= 1'b1;
      end else if (resolve) begin
        requested_q <= 1'b0;
      end
      snapshot_ctrl_drop <= drop;
    end
  end

  // Copy engine: ring read in one cycle, buffer write in the next
  assign copy_read = copy_left_q != '0;
  assign copy_busy = copy_read || copy_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_left_q <= '0;
      copy_source_q <= '0;
      copy_write_q <= 1'b0;
      fill_q <= '0;
    end else begin
      if (copy_start) begin
        copy_left_q   <= leaving_q.length;
        copy_source_q <= leaving_q.arrival - SEQ_W'(leaving_q.pre);
      end else if (copy_read) begin
        copy_left_q   <= copy_left_q - 1'b1;
        copy_source_q <= copy_source_q + 1'b1;
      end
      copy_write_q <= copy_read;
      if (copy_write_q) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  kgl_ram_1r1w #(
      .DEPTH(SNAP_BUFFER_WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (copy_write_q),
      .wr_addr(fill_q),
      .wr_data(ring_read_data),
      .rd_en  (egress_lane_snap_read),
      .rd_addr(egress_lane_snap_address),
      .rd_data(lane_egress_snap_data)
  );

  // Space is taken at the copy start and returned in the cycle after a pop
  assign queue_pop = egress_lane_snap_pop;
  assign free_taken = copy_start ? SPACE_W'(leaving_q.length) : '0;
  assign free_returned = queue_pop ? SPACE_W'(queue_head.length) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= SPACE_W'(SNAP_BUFFER_WORDS);
      head_q <= '0;
    end else begin
      free_q <= free_q - free_taken + free_returned;
      if (queue_pop) begin
        head_q <= head_q + SNAP_ADDR_W'(queue_head.length);
      end
    end
  end

  // Descriptors, queued at the copy start
  assign queue_in = '{
          length: leaving_q.length,
          pre: leaving_q.pre,
          trigger_count: leaving_q.trigger_count
      };

  kgl_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (copy_start),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .count    (queue_count),
      .full     (queue_full_unused),
      .empty    (queue_empty_unused)
  );

  // The newest descriptor stays hidden until its last word is written
  assign lane_egress_snap_valid = queue_valid && !(copy_busy && (queue_count == QUEUE_COUNT_W'(1)));
  assign lane_egress_snap_desc = '{
          address: head_q,
          length: queue_head.length,
          pre: queue_head.pre,
          trigger_count: queue_head.trigger_count
      };

  // Fields this module does not read
  assign count_top_unused = ctrl_lane_time_count[SAMPLE_COUNT_W-1:TRIGGER_W];
  assign cfg_unused = ctrl_lane_cfg;
  assign token_unused = token_s4;

endmodule
