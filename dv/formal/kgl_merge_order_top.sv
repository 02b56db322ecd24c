// Four-block kgl_merge under a free-running model of the admit heads
module kgl_merge_order_top
  import kgl_pkg::*;
(
    input logic       clk,
    input logic       write_valid,
    input logic [1:0] write_block,
    input logic [2:0] write_offset,
    input logic       write_half,
    input logic [3:0] head_delay,
    input logic       single_ready
);

  localparam int unsigned NUM_BLOCKS = 4;
  localparam int unsigned SEQ_W = 3;

  logic rst_n;
  logic running;

  kgl_formal_reset u_reset (
      .clk    (clk),
      .rst_n  (rst_n),
      .running(running)
  );

  // Time base
  // The horizon steps every cycle, which keeps times constant per step and
  // the problem small. How fast singles pass it is still free through the
  // write offsets below.
  kgl_count_t horizon_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      horizon_q <= '0;
    end else begin
      horizon_q <= horizon_q + 1'b1;
    end
  end

  // Admit model: two buffered singles per block, heads shown late at will
  logic        [NUM_BLOCKS-1:0]                       head_valid;
  kgl_single_t [NUM_BLOCKS-1:0]                       head;
  logic        [NUM_BLOCKS-1:0]                       pending;
  logic                                               pop_valid;
  logic        [   BLOCK_W-1:0]                       pop_block;
  logic                                               single_valid;
  kgl_single_t                                        single;
  kgl_time_t                                          progress;
  logic                                               egress_valid;
  kgl_single_t                                        egress_single;
  logic                                               idle;

  kgl_time_t   [NUM_BLOCKS-1:0][      1:0]            entry_time_q;
  logic        [NUM_BLOCKS-1:0][      1:0][SEQ_W-1:0] entry_seq_q;
  logic        [NUM_BLOCKS-1:0][      1:0]            entry_count_q;
  logic        [NUM_BLOCKS-1:0]                       visible_q;
  logic        [NUM_BLOCKS-1:0][SEQ_W-1:0]            write_seq_q;
  kgl_time_t   [NUM_BLOCKS-1:0]                       last_time_q;
  logic        [NUM_BLOCKS-1:0]                       last_valid_q;

  kgl_time_t                                          write_time;
  logic                                               write_legal;

  // New singles lie a few samples past the horizon, so none is late, and a
  // write out of block order is ignored. Two fraction values are enough to
  // make ties and near ties.
  assign write_time = {horizon_q + kgl_count_t'(write_offset), write_half, 5'd0};
  assign write_legal = write_valid && (!last_valid_q[write_block] || time_before(
      last_time_q[write_block], write_time
  ));

  for (genvar b = 0; b < NUM_BLOCKS; b++) begin : g_block
    logic       popped;
    logic       written;
    logic [1:0] count_after_pop;

    assign popped = pop_valid && (pop_block == BLOCK_W'(b));
    assign count_after_pop = entry_count_q[b] - 2'(popped);
    assign written = write_legal && (write_block == 2'(b)) && (count_after_pop != 2'd2);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_count_q[b] <= '0;
        visible_q[b]     <= 1'b0;
        write_seq_q[b]   <= '0;
        last_valid_q[b]  <= 1'b0;
      end else begin
        entry_count_q[b] <= count_after_pop + 2'(written);
        if (popped) begin
          visible_q[b] <= (count_after_pop != '0) && !head_delay[b];
        end else if (entry_count_q[b] == '0) begin
          visible_q[b] <= 1'b0;
        end else if (!visible_q[b]) begin
          visible_q[b] <= !head_delay[b];
        end
        if (written) begin
          write_seq_q[b]  <= write_seq_q[b] + 1'b1;
          last_valid_q[b] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (popped) begin
        entry_time_q[b][0] <= entry_time_q[b][1];
        entry_seq_q[b][0]  <= entry_seq_q[b][1];
      end
      if (written) begin
        entry_time_q[b][count_after_pop[0]] <= write_time;
        entry_seq_q[b][count_after_pop[0]]  <= write_seq_q[b];
        last_time_q[b]                      <= write_time;
      end
    end

    assign head_valid[b] = visible_q[b] && (entry_count_q[b] != '0);
    assign pending[b] = !visible_q[b] && (entry_count_q[b] != '0);

    always_comb begin
      head[b]            = '0;
      head[b].time_stamp = entry_time_q[b][0];
      head[b].block      = BLOCK_W'(b);
      head[b].crystal    = CRYSTAL_W'(entry_seq_q[b][0]);
    end
  end

  kgl_merge #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_merge (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_merge_horizon       (horizon_q),
      .admit_merge_head_valid   (head_valid),
      .admit_merge_head         (head),
      .admit_merge_pending      (pending),
      .merge_admit_pop_valid    (pop_valid),
      .merge_admit_pop_block    (pop_block),
      .merge_coinc_single_valid (single_valid),
      .merge_coinc_single       (single),
      .coinc_merge_single_ready (single_ready),
      .merge_coinc_progress     (progress),
      .merge_egress_single_valid(egress_valid),
      .merge_egress_single      (egress_single),
      .merge_ctrl_idle          (idle)
  );

  // Observers
  logic                                  release_now;
  logic                                  out_last_valid_q;
  kgl_time_t                             out_last_time_q;
  logic      [   BLOCK_W-1:0]            out_last_block_q;
  logic      [NUM_BLOCKS-1:0][SEQ_W-1:0] release_seq_q;
  logic                                  order_error_q;
  logic                                  repeat_error_q;
  logic                                  pop_error_q;
  logic                                  horizon_error_q;
  logic                                  progress_error_q;
  logic                                  key_after_last;

  assign release_now = single_valid && single_ready;
  assign key_after_last = time_before(
      out_last_time_q, single.time_stamp
  ) || ((out_last_time_q == single.time_stamp) && (single.block > out_last_block_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_last_valid_q <= 1'b0;
      out_last_time_q  <= '0;
      out_last_block_q <= '0;
      release_seq_q    <= '0;
      order_error_q    <= 1'b0;
      repeat_error_q   <= 1'b0;
      pop_error_q      <= 1'b0;
      horizon_error_q  <= 1'b0;
      progress_error_q <= 1'b0;
    end else begin
      if (release_now) begin
        out_last_valid_q <= 1'b1;
        out_last_time_q <= single.time_stamp;
        out_last_block_q <= single.block;
        release_seq_q[single.block[1:0]] <= release_seq_q[single.block[1:0]] + 1'b1;
      end
      order_error_q <= order_error_q || (release_now && out_last_valid_q && !key_after_last);
      repeat_error_q <= repeat_error_q ||
          (release_now && (single.crystal[SEQ_W-1:0] != release_seq_q[single.block[1:0]]));
      pop_error_q <= pop_error_q ||
          (pop_valid && ((pop_block >= BLOCK_W'(NUM_BLOCKS)) || !head_valid[pop_block[1:0]]));
      horizon_error_q <= horizon_error_q || (release_now && !count_before(
          single.time_stamp[TIME_W-1-:SAMPLE_COUNT_W], horizon_q
      ));
      progress_error_q <= progress_error_q || (single_valid && !time_before(
          progress, single.time_stamp
      ));
    end
  end

  // Merged stream in (time, block) order
  a_order :
  assert property (@(posedge clk) !order_error_q);

  // Each block's singles released once each and in turn, none skipped
  a_once :
  assert property (@(posedge clk) !repeat_error_q);

  a_pop_visible :
  assert property (@(posedge clk) !pop_error_q);

  a_below_horizon :
  assert property (@(posedge clk) !horizon_error_q);

  a_progress_below_single :
  assert property (@(posedge clk) !progress_error_q);

  logic unused_outputs;
  assign unused_outputs = ^{egress_valid, egress_single, idle};

endmodule
