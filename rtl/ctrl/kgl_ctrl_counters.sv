// Event counters of the chip.
// Lane strobes are registered and then counted by per-counter incrementers,
// because every lane can report in every instant. Block builder, admission
// and singles-list events carry a block index and go through shared
// incrementers. LOSS sums its sources per block in its own adder. The
// cascade counters take several events per cycle, each in its own adder.
module kgl_ctrl_counters
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    // Event sources
    input kgl_lane_events_t [NUM_BLOCKS-1:0] lane_ctrl_events,
    input kgl_single_event_t build_ctrl_event,
    input kgl_single_event_t admit_ctrl_event,
    input logic egress_ctrl_singles_drop,
    input logic [BLOCK_W-1:0] egress_ctrl_singles_drop_block,
    input kgl_coinc_events_t coinc_ctrl_events,
    input logic time_counters_sync_ignored,
    input kgl_casc_events_t casc_ctrl_events,

    // Register reads
    input logic [3:0] apb_counters_block_word,
    output logic [NUM_BLOCKS-1:0][31:0] counters_apb_block_data,
    input logic [2:0] apb_counters_global_word,
    output logic [31:0] counters_apb_global_data,
    input logic [3:0] apb_counters_casc_word,
    output logic [31:0] counters_apb_casc_data,

    // Values for frame marks
    output logic [NUM_BLOCKS-1:0][31:0] counters_frame_accepted,
    output logic [NUM_BLOCKS-1:0][31:0] counters_frame_pileup,
    output logic [NUM_BLOCKS-1:0][31:0] counters_frame_loss,
    output logic [NUM_BLOCKS-1:0][31:0] counters_frame_dead_time
);

  // Per-block counter words, in register order
  localparam int unsigned WORD_ACCEPTED = 0;
  localparam int unsigned WORD_PILEUP = 1;
  localparam int unsigned WORD_DRAIN_LOSS = 2;
  localparam int unsigned WORD_ADMISSION_DROP = 3;
  localparam int unsigned WORD_BUFFER_FULL_DROP = 4;
  localparam int unsigned WORD_LATE_DROP = 5;
  localparam int unsigned WORD_INVALID_ENERGY = 6;
  localparam int unsigned WORD_DISABLED_CRYSTAL = 7;
  localparam int unsigned WORD_NO_TIME = 8;
  localparam int unsigned WORD_DEAD_TIME = 9;
  localparam int unsigned WORD_TAG_ERRORS = 10;
  localparam int unsigned WORD_OVERRANGE = 11;
  localparam int unsigned WORD_STUCK_EVENTS = 12;
  localparam int unsigned WORD_SINGLES_LIST_DROP = 13;
  localparam int unsigned WORD_SNAPSHOT_DROP = 14;
  localparam int unsigned WORD_LOSS = 15;
  localparam int unsigned BLOCK_WORDS = 16;

  // Shared-incrementer kinds
  localparam int unsigned ADMIT_KINDS = 4;
  localparam int unsigned BUILD_KINDS = 2;
  localparam int unsigned GLOBAL_WORDS = 6;
  localparam int unsigned CASC_WORDS = 7;
  localparam int unsigned CASC_WORD_FIRST = 4;
  localparam int unsigned LOSS_INCREMENT_W = 3;

  // Admission events
  logic admit_valid;
  logic [1:0] admit_kind;
  logic [NUM_BLOCKS-1:0][ADMIT_KINDS-1:0][31:0] admit_counters;

  always_comb begin
    admit_valid = admit_ctrl_event.valid;
    admit_kind  = '0;
    unique case (admit_ctrl_event.kind)
      SINGLE_ACCEPTED:       admit_kind = 2'd0;
      SINGLE_ADMISSION_DROP: admit_kind = 2'd1;
      SINGLE_BUFFER_FULL:    admit_kind = 2'd2;
      SINGLE_LATE:           admit_kind = 2'd3;
      default:               admit_valid = 1'b0;
    endcase
  end

  kgl_ctrl_event_bank #(
      .BLOCKS(NUM_BLOCKS),
      .KINDS (ADMIT_KINDS)
  ) u_admit_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .source_bank_valid(admit_valid),
      .source_bank_block(admit_ctrl_event.block),
      .source_bank_kind (admit_kind),
      .bank_counters    (admit_counters)
  );

  // Block builder drops
  logic build_valid;
  logic build_kind;
  logic [NUM_BLOCKS-1:0][BUILD_KINDS-1:0][31:0] build_counters;

  always_comb begin
    build_valid = build_ctrl_event.valid;
    build_kind  = 1'b0;
    unique case (build_ctrl_event.kind)
      SINGLE_INVALID_ENERGY: build_kind = 1'b0;
      SINGLE_DISABLED:       build_kind = 1'b1;
      default:               build_valid = 1'b0;
    endcase
  end

  kgl_ctrl_event_bank #(
      .BLOCKS(NUM_BLOCKS),
      .KINDS (BUILD_KINDS)
  ) u_build_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .source_bank_valid(build_valid),
      .source_bank_block(build_ctrl_event.block),
      .source_bank_kind (build_kind),
      .bank_counters    (build_counters)
  );

  // Singles-list drops
  logic [NUM_BLOCKS-1:0][0:0][31:0] singles_counters;

  kgl_ctrl_event_bank #(
      .BLOCKS(NUM_BLOCKS),
      .KINDS (1)
  ) u_singles_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .source_bank_valid(egress_ctrl_singles_drop),
      .source_bank_block(egress_ctrl_singles_drop_block),
      .source_bank_kind (1'b0),
      .bank_counters    (singles_counters)
  );

  // Lane counters and LOSS
  logic [NUM_BLOCKS-1:0][BLOCK_WORDS-1:0][31:0] block_counters;

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    kgl_lane_events_t events_s1_q;
    logic [LOSS_INCREMENT_W-1:0] loss_increment_s1_q;
    logic build_loss;
    logic admit_loss;
    logic [1:0] events_unused;

    logic [31:0] pileup_q;
    logic [31:0] drain_loss_q;
    logic [31:0] no_time_q;
    logic [31:0] dead_time_q;
    logic [31:0] tag_errors_q;
    logic [31:0] overrange_q;
    logic [31:0] stuck_events_q;
    logic [31:0] snapshot_drop_q;
    logic [31:0] loss_q;

    assign build_loss = build_valid && build_ctrl_event.block == BLOCK_W'(block);
    assign admit_loss = admit_valid && admit_ctrl_event.block == BLOCK_W'(block) &&
        admit_ctrl_event.kind != SINGLE_ACCEPTED;

    // Arrivals and opened hits are checked in the lane, not counted
    assign events_unused = {events_s1_q.arrival, events_s1_q.hit_opened};

    // Event capture
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        events_s1_q <= '0;
        loss_increment_s1_q <= '0;
      end else begin
        events_s1_q <= lane_ctrl_events[block];
        loss_increment_s1_q <= LOSS_INCREMENT_W'(lane_ctrl_events[block].drain_loss) +
            LOSS_INCREMENT_W'(lane_ctrl_events[block].no_time) +
            LOSS_INCREMENT_W'(build_loss) + LOSS_INCREMENT_W'(admit_loss);
      end
    end

    // Increments
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pileup_q <= '0;
        drain_loss_q <= '0;
        no_time_q <= '0;
        dead_time_q <= '0;
        tag_errors_q <= '0;
        overrange_q <= '0;
        stuck_events_q <= '0;
        snapshot_drop_q <= '0;
        loss_q <= '0;
      end else begin
        if (events_s1_q.pileup) begin
          pileup_q <= pileup_q + 32'd1;
        end
        if (events_s1_q.drain_loss) begin
          drain_loss_q <= drain_loss_q + 32'd1;
        end
        if (events_s1_q.no_time) begin
          no_time_q <= no_time_q + 32'd1;
        end
        if (events_s1_q.dead_time) begin
          dead_time_q <= dead_time_q + 32'd1;
        end
        if (events_s1_q.tag_error) begin
          tag_errors_q <= tag_errors_q + 32'd1;
        end
        if (events_s1_q.overrange != '0) begin
          overrange_q <= overrange_q + 32'(events_s1_q.overrange);
        end
        if (events_s1_q.stuck_event) begin
          stuck_events_q <= stuck_events_q + 32'd1;
        end
        if (events_s1_q.snapshot_drop) begin
          snapshot_drop_q <= snapshot_drop_q + 32'd1;
        end
        if (loss_increment_s1_q != '0) begin
          loss_q <= loss_q + 32'(loss_increment_s1_q);
        end
      end
    end

    // Register order
    assign block_counters[block][WORD_ACCEPTED] = admit_counters[block][0];
    assign block_counters[block][WORD_PILEUP] = pileup_q;
    assign block_counters[block][WORD_DRAIN_LOSS] = drain_loss_q;
    assign block_counters[block][WORD_ADMISSION_DROP] = admit_counters[block][1];
    assign block_counters[block][WORD_BUFFER_FULL_DROP] = admit_counters[block][2];
    assign block_counters[block][WORD_LATE_DROP] = admit_counters[block][3];
    assign block_counters[block][WORD_INVALID_ENERGY] = build_counters[block][0];
    assign block_counters[block][WORD_DISABLED_CRYSTAL] = build_counters[block][1];
    assign block_counters[block][WORD_NO_TIME] = no_time_q;
    assign block_counters[block][WORD_DEAD_TIME] = dead_time_q;
    assign block_counters[block][WORD_TAG_ERRORS] = tag_errors_q;
    assign block_counters[block][WORD_OVERRANGE] = overrange_q;
    assign block_counters[block][WORD_STUCK_EVENTS] = stuck_events_q;
    assign block_counters[block][WORD_SINGLES_LIST_DROP] = singles_counters[block][0];
    assign block_counters[block][WORD_SNAPSHOT_DROP] = snapshot_drop_q;
    assign block_counters[block][WORD_LOSS] = loss_q;

    assign counters_apb_block_data[block] = block_counters[block][apb_counters_block_word];

    assign counters_frame_accepted[block] = admit_counters[block][0];
    assign counters_frame_pileup[block] = pileup_q;
    assign counters_frame_loss[block] = loss_q;
    assign counters_frame_dead_time[block] = dead_time_q;
  end

  // Coincidence and sync counters
  kgl_coinc_events_t coinc_events_s1_q;
  logic sync_ignored_s1_q;
  logic [GLOBAL_WORDS-1:0][31:0] global_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coinc_events_s1_q <= '0;
      sync_ignored_s1_q <= 1'b0;
    end else begin
      coinc_events_s1_q <= coinc_ctrl_events;
      sync_ignored_s1_q <= time_counters_sync_ignored;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_q <= '0;
    end else begin
      if (coinc_events_s1_q.prompt) begin
        global_q[0] <= global_q[0] + 32'd1;
      end
      if (coinc_events_s1_q.delayed) begin
        global_q[1] <= global_q[1] + 32'd1;
      end
      if (coinc_events_s1_q.killed != '0) begin
        global_q[2] <= global_q[2] + 32'(coinc_events_s1_q.killed);
      end
      if (coinc_events_s1_q.window_overflow) begin
        global_q[3] <= global_q[3] + 32'd1;
      end
      if (coinc_events_s1_q.delay_drop) begin
        global_q[4] <= global_q[4] + 32'd1;
      end
      if (sync_ignored_s1_q) begin
        global_q[5] <= global_q[5] + 32'd1;
      end
    end
  end

  always_comb begin
    counters_apb_global_data = '0;
    if (32'(apb_counters_global_word) < GLOBAL_WORDS) begin
      counters_apb_global_data = global_q[apb_counters_global_word];
    end
  end

  // Cascade counters, in register order from CASC_TX_SINGLES
  kgl_casc_events_t casc_events_s1_q;
  logic [CASC_WORDS-1:0][31:0] casc_q;
  logic [3:0] casc_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      casc_events_s1_q <= '0;
    end else begin
      casc_events_s1_q <= casc_ctrl_events;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      casc_q <= '0;
    end else begin
      if (casc_events_s1_q.tx_single) begin
        casc_q[0] <= casc_q[0] + 32'd1;
      end
      if (casc_events_s1_q.tx_drop) begin
        casc_q[1] <= casc_q[1] + 32'd1;
      end
      if (casc_events_s1_q.rx_single) begin
        casc_q[2] <= casc_q[2] + 32'd1;
      end
      if (casc_events_s1_q.rx_late) begin
        casc_q[3] <= casc_q[3] + 32'd1;
      end
      if (casc_events_s1_q.rx_lost != '0) begin
        casc_q[4] <= casc_q[4] + 32'(casc_events_s1_q.rx_lost);
      end
      if (casc_events_s1_q.rx_error) begin
        casc_q[5] <= casc_q[5] + 32'd1;
      end
      if (coinc_events_s1_q.withheld != '0) begin
        casc_q[6] <= casc_q[6] + 32'(coinc_events_s1_q.withheld);
      end
    end
  end

  assign casc_index = apb_counters_casc_word - 4'(CASC_WORD_FIRST);

  always_comb begin
    counters_apb_casc_data = '0;
    if (32'(casc_index) < CASC_WORDS) begin
      counters_apb_casc_data = casc_q[casc_index];
    end
  end

endmodule
