// Prompt kgl_coinc_window at four blocks under a free merged stream
module kgl_coinc_order_top
  import kgl_pkg::*;
(
    input logic       clk,
    input logic       single_offer,
    input logic [1:0] single_block,
    input logic [1:0] single_step,
    input logic [1:0] progress_step,
    input logic       out_ready
);

  localparam int unsigned NUM_BLOCKS = 4;
  localparam int unsigned SEQ_W = 6;
  localparam kgl_time_t STEP = kgl_time_t'(16);

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

  // All pairs are reported, which gives the most records to order, and the
  // window of half a sample spans two time steps of the stream below
  localparam logic [COINC_WINDOW_W-1:0] WINDOW = COINC_WINDOW_W'(32);

  // Merged stream: times rise in steps of a quarter sample, equal times come
  // in block order, and every single carries its place in the stream
  logic in_ready;
  logic pending_q;
  kgl_ring_single_t pending_single_q;
  kgl_ring_single_t next_single;
  logic [SEQ_W-1:0] seq_q;
  kgl_time_t last_time_q;
  logic [1:0] last_block_q;
  logic last_valid_q;
  kgl_time_t progress_q;
  kgl_time_t progress_next;
  logic offer_legal;
  logic accepted;

  always_comb begin
    next_single            = '0;
    next_single.time_stamp = last_time_q + STEP * kgl_time_t'(single_step);
    next_single.block      = RING_BLOCK_W'(single_block);
    next_single.crystal    = CRYSTAL_W'(seq_q);
  end

  // The progress never passes a single that is still to come
  logic pending_hold;
  logic progress_move;
  kgl_time_t progress_new;

  assign accepted = pending_q && in_ready;
  assign pending_hold = pending_q && !accepted;
  assign progress_next = progress_q + STEP * kgl_time_t'(2) * kgl_time_t'(progress_step);
  assign progress_move = !pending_hold || time_before(progress_next, pending_single_q.time_stamp);
  assign progress_new = progress_move ? progress_next : progress_q;
  assign offer_legal = single_offer && !pending_hold && time_before(
      progress_new, next_single.time_stamp
  ) && (!last_valid_q || (single_step != '0) || (single_block > last_block_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q    <= 1'b0;
      seq_q        <= '0;
      last_valid_q <= 1'b0;
      last_time_q  <= kgl_time_t'(64);
      last_block_q <= '0;
      progress_q   <= '0;
    end else begin
      progress_q <= progress_new;
      if (offer_legal) begin
        pending_q        <= 1'b1;
        pending_single_q <= next_single;
        seq_q            <= seq_q + 1'b1;
        last_valid_q     <= 1'b1;
        last_time_q      <= next_single.time_stamp;
        last_block_q     <= single_block;
      end else if (accepted) begin
        pending_q <= 1'b0;
      end
    end
  end

  logic       out_valid;
  kgl_coinc_t record;
  logic       killed;
  logic       overflow;
  logic       idle;

  // Every block is owned and no gap is open
  logic       withheld;
  kgl_time_t  decided_progress;

  kgl_coinc_window #(
      .NUM_BLOCKS  (NUM_BLOCKS),
      .LOCAL_BLOCKS(NUM_BLOCKS),
      .GAP_SPANS   (1),
      .DELAYED     (1'b0)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (1'b1),
      .policy          (POLICY_ALL_PAIRS),
      .window          (WINDOW),
      .energy_low      ('0),
      .energy_high     ('1),
      .pair_map        ('1),
      .position        (1'b0),
      .gap_enable      (1'b0),
      .gaps            ('0),
      .in_valid        (pending_q),
      .in_ready        (in_ready),
      .in_single       (pending_single_q),
      .in_copy         (1'b0),
      .in_time         (pending_single_q.time_stamp),
      .in_progress     (progress_q),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out_record      (record),
      .event_killed    (killed),
      .event_withheld  (withheld),
      .event_overflow  (overflow),
      .decided_progress(decided_progress),
      .idle            (idle)
  );

  // Records in stream order of B, then of A, so no pair twice
  logic sent;
  logic last_sent_valid_q;
  logic [SEQ_W-1:0] last_b_q;
  logic [SEQ_W-1:0] last_a_q;
  logic [SEQ_W-1:0] record_a;
  logic [SEQ_W-1:0] record_b;
  kgl_time_t record_span;

  assign sent = out_valid && out_ready;
  assign record_a = record.single_a.crystal[SEQ_W-1:0];
  assign record_b = record.single_b.crystal[SEQ_W-1:0];
  assign record_span = record.single_b.time_stamp - record.single_a.time_stamp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sent_valid_q <= 1'b0;
    end else if (sent) begin
      last_sent_valid_q <= 1'b1;
      last_b_q          <= record_b;
      last_a_q          <= record_a;
    end
  end

  a_record_order :
  assert property (@(posedge clk) !rst_n || !sent || !last_sent_valid_q ||
      (record_b > last_b_q) || ((record_b == last_b_q) && (record_a > last_a_q)));

  // Each record is a candidate pair with its time difference
  a_record_candidate :
  assert property (@(posedge clk) !rst_n || !sent ||
      ((record_a < record_b) && (record.single_a.block != record.single_b.block) &&
      !time_before(
      record.single_b.time_stamp, record.single_a.time_stamp
  ) && (record_span <= kgl_time_t'(WINDOW)) && (record.time_difference == DT_W'(record_span))));

  logic unused_outputs;
  assign unused_outputs = ^{killed, withheld, overflow, decided_progress, idle, running};

endmodule
