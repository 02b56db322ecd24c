// Output scheduler and AXI4-Stream master.
// Coincidence records, singles-list entries, snapshots and frame marks wait in
// their own queues. Two block schedulers and a class scheduler choose the next
// packet while the current one is sent, and the issuer reads and formats it
// one beat per cycle into a registered AXI4-Stream output.
module kgl_egress
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,

    // Active scheduling configuration
    input logic [3:0][QUANTUM_W-1:0] ctrl_egress_quantum,
    input logic [6:0] ctrl_egress_high_water,
    input kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_egress_share_cfg,
    input logic [NUM_BLOCKS-1:0] ctrl_egress_singles_enable,

    // Coincidence records
    input logic coinc_egress_prompt_valid,
    input kgl_coinc_t coinc_egress_prompt,
    output logic egress_coinc_prompt_ready,
    input logic coinc_egress_delayed_valid,
    input kgl_coinc_t coinc_egress_delayed,
    output logic egress_coinc_delayed_ready,

    // Singles list, never stalled
    input logic merge_egress_single_valid,
    input kgl_single_t merge_egress_single,

    // Snapshot packet buffers
    input logic [NUM_BLOCKS-1:0] lane_egress_snap_valid,
    input kgl_snap_desc_t [NUM_BLOCKS-1:0] lane_egress_snap_desc,
    output logic [NUM_BLOCKS-1:0] egress_lane_snap_pop,
    output logic [NUM_BLOCKS-1:0] egress_lane_snap_read,
    output logic [SNAP_ADDR_W-1:0] egress_lane_snap_address,
    input logic [NUM_BLOCKS-1:0][63:0] lane_egress_snap_data,

    // Frame marks: kgl_ctrl holds the counter values of the boundary
    input logic ctrl_egress_frame_valid,
    input logic [31:0] ctrl_egress_frame_number,
    input kgl_count_t ctrl_egress_frame_time,
    output logic egress_ctrl_frame_taken,
    output logic egress_ctrl_frame_read,
    output logic [BLOCK_W:0] egress_ctrl_frame_word,
    input logic [63:0] ctrl_egress_frame_data,

    // Singles-list drops
    output logic egress_ctrl_singles_drop,
    output logic [BLOCK_W-1:0] egress_ctrl_singles_drop_block,

    // AXI4-Stream master
    output logic [63:0] m_axis_tdata,
    output logic m_axis_tvalid,
    output logic m_axis_tlast,
    input logic m_axis_tready
);
  localparam int unsigned INDEX_W = $clog2(NUM_BLOCKS);
  localparam int unsigned PACKET_LENGTH_W = 8;
  localparam int unsigned HIGH_WATER_W = 7;
  localparam int unsigned COINC_QUEUE_DEPTH = 64;
  localparam int unsigned SINGLES_QUEUE_DEPTH = 8;
  localparam int unsigned SINGLES_COUNT_W = $clog2(SINGLES_QUEUE_DEPTH + 1);

  // Weights
  logic [NUM_BLOCKS-1:0][WEIGHT_W-1:0] singles_weight;
  logic [NUM_BLOCKS-1:0][WEIGHT_W-1:0] snapshot_weight;

  always_comb begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      singles_weight[b]  = ctrl_egress_share_cfg[b].singles_weight;
      snapshot_weight[b] = ctrl_egress_share_cfg[b].snapshot_weight;
    end
  end

  // Coincidence queues
  logic             prompt_pending;
  logic             prompt_urgent;
  logic             prompt_take;
  logic             prompt_read;
  logic [2:0][63:0] prompt_beats;
  logic             delayed_pending;
  logic             delayed_urgent;
  logic             delayed_take;
  logic             delayed_read;
  logic [2:0][63:0] delayed_beats;

  kgl_egress_coinc_queue #(
      .DEPTH       (COINC_QUEUE_DEPTH),
      .PACKET_TYPE (PACKET_PROMPT),
      .HIGH_WATER_W(HIGH_WATER_W)
  ) u_prompt_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .high_water   (ctrl_egress_high_water),
      .in_valid     (coinc_egress_prompt_valid),
      .in_record    (coinc_egress_prompt),
      .in_ready     (egress_coinc_prompt_ready),
      .sched_pending(prompt_pending),
      .sched_urgent (prompt_urgent),
      .sched_take   (prompt_take),
      .issue_read   (prompt_read),
      .record_beats (prompt_beats)
  );

  kgl_egress_coinc_queue #(
      .DEPTH       (COINC_QUEUE_DEPTH),
      .PACKET_TYPE (PACKET_DELAYED),
      .HIGH_WATER_W(HIGH_WATER_W)
  ) u_delayed_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .high_water   (ctrl_egress_high_water),
      .in_valid     (coinc_egress_delayed_valid),
      .in_record    (coinc_egress_delayed),
      .in_ready     (egress_coinc_delayed_ready),
      .sched_pending(delayed_pending),
      .sched_urgent (delayed_urgent),
      .sched_take   (delayed_take),
      .issue_read   (delayed_read),
      .record_beats (delayed_beats)
  );

  // Singles list
  logic [NUM_BLOCKS-1:0][SINGLES_COUNT_W-1:0] singles_unclaimed;
  logic                                       singles_claim;
  logic [   INDEX_W-1:0]                      singles_claim_block;
  logic                                       singles_read;
  logic [   INDEX_W-1:0]                      singles_read_block;
  logic [           1:0][               63:0] single_beats;
  logic                                       singles_head_valid;
  logic [   INDEX_W-1:0]                      singles_head_block;
  logic                                       singles_head_take;

  kgl_egress_singles_queue #(
      .NUM_BLOCKS (NUM_BLOCKS),
      .QUEUE_DEPTH(SINGLES_QUEUE_DEPTH)
  ) u_singles_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .singles_enable  (ctrl_egress_singles_enable),
      .in_valid        (merge_egress_single_valid),
      .in_single       (merge_egress_single),
      .drop            (egress_ctrl_singles_drop),
      .drop_block      (egress_ctrl_singles_drop_block),
      .unclaimed       (singles_unclaimed),
      .sched_take      (singles_claim),
      .sched_take_block(singles_claim_block),
      .issue_read      (singles_read),
      .issue_read_block(singles_read_block),
      .single_beats    (single_beats)
  );

  kgl_egress_singles_sched #(
      .NUM_BLOCKS   (NUM_BLOCKS),
      .QUEUE_COUNT_W(SINGLES_COUNT_W)
  ) u_singles_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .weight          (singles_weight),
      .unclaimed       (singles_unclaimed),
      .sched_take      (singles_claim),
      .sched_take_block(singles_claim_block),
      .head_valid      (singles_head_valid),
      .head_block      (singles_head_block),
      .head_take       (singles_head_take)
  );

  // Snapshots
  logic                                 snap_head_valid;
  logic           [        INDEX_W-1:0] snap_head_block;
  kgl_snap_desc_t                       snap_head_desc;
  logic           [PACKET_LENGTH_W-1:0] snap_head_length;
  logic                                 snap_head_take;

  kgl_egress_snap_sched #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_snap_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .weight     (snapshot_weight),
      .lane_valid (lane_egress_snap_valid),
      .lane_desc  (lane_egress_snap_desc),
      .issue_done (egress_lane_snap_pop),
      .head_valid (snap_head_valid),
      .head_block (snap_head_block),
      .head_desc  (snap_head_desc),
      .head_length(snap_head_length),
      .head_take  (snap_head_take)
  );

  // Class scheduler
  logic                                 decision_ready;
  logic                                 decision_valid;
  kgl_packet_e                          decision_type;
  logic           [        INDEX_W-1:0] decision_block;
  logic           [PACKET_LENGTH_W-1:0] decision_length;
  kgl_snap_desc_t                       decision_desc;

  kgl_egress_class_sched #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_class_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .quantum        (ctrl_egress_quantum),
      .frame_valid    (ctrl_egress_frame_valid),
      .frame_taken    (egress_ctrl_frame_taken),
      .prompt_pending (prompt_pending),
      .prompt_urgent  (prompt_urgent),
      .prompt_take    (prompt_take),
      .delayed_pending(delayed_pending),
      .delayed_urgent (delayed_urgent),
      .delayed_take   (delayed_take),
      .singles_valid  (singles_head_valid),
      .singles_block  (singles_head_block),
      .singles_take   (singles_head_take),
      .snap_valid     (snap_head_valid),
      .snap_block     (snap_head_block),
      .snap_desc      (snap_head_desc),
      .snap_length    (snap_head_length),
      .snap_take      (snap_head_take),
      .decision_ready (decision_ready),
      .decision_valid (decision_valid),
      .decision_type  (decision_type),
      .decision_block (decision_block),
      .decision_length(decision_length),
      .decision_desc  (decision_desc)
  );

  // Packet issue and output
  kgl_egress_issue #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .decision_valid    (decision_valid),
      .decision_type     (decision_type),
      .decision_block    (decision_block),
      .decision_length   (decision_length),
      .decision_desc     (decision_desc),
      .decision_ready    (decision_ready),
      .prompt_read       (prompt_read),
      .prompt_beats      (prompt_beats),
      .delayed_read      (delayed_read),
      .delayed_beats     (delayed_beats),
      .singles_read      (singles_read),
      .singles_read_block(singles_read_block),
      .single_beats      (single_beats),
      .snap_read         (egress_lane_snap_read),
      .snap_address      (egress_lane_snap_address),
      .snap_data         (lane_egress_snap_data),
      .snap_done         (egress_lane_snap_pop),
      .frame_number      (ctrl_egress_frame_number),
      .frame_time        (ctrl_egress_frame_time),
      .frame_read        (egress_ctrl_frame_read),
      .frame_word        (egress_ctrl_frame_word),
      .frame_data        (ctrl_egress_frame_data),
      .frame_taken       (egress_ctrl_frame_taken),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tlast      (m_axis_tlast),
      .m_axis_tready     (m_axis_tready)
  );

endmodule
