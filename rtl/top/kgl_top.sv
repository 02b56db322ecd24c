// Kinglet-DAQ top level
module kgl_top
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS   = 16,
    parameter int unsigned SAMPLE_WIDTH = 14,
    parameter int unsigned MERGE_DEPTH  = 128
) (
    input logic clk,
    input logic rst_n,

    // ADC lanes
    input logic [NUM_BLOCKS*SAMPLE_WIDTH-1:0] lane_sample,
    input logic [2*NUM_BLOCKS-1:0] lane_tag,
    input logic [NUM_BLOCKS-1:0] lane_valid,

    // Scanner sync
    input logic sync,

    // APB4 slave
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // AXI4-Stream master
    output logic [63:0] m_axis_tdata,
    output logic m_axis_tvalid,
    output logic m_axis_tlast,
    input logic m_axis_tready,

    // Cascade link to the other chip
    output logic [63:0] m_casc_tdata,
    output logic m_casc_tvalid,
    output logic m_casc_tlast,
    input logic m_casc_tready,
    input logic [63:0] s_casc_tdata,
    input logic s_casc_tvalid,
    input logic s_casc_tlast,
    output logic s_casc_tready
);

  localparam int unsigned RING_BLOCKS = 2 * NUM_BLOCKS;

  // Reset release
  logic rst_sync_n;
  logic rst_port_n;

  // Lanes
  kgl_count_t ctrl_lane_time_count;
  logic ctrl_lane_time_step;
  logic ctrl_lane_run;
  logic ctrl_lane_snapshot_enable;
  kgl_lane_cfg_t [NUM_BLOCKS-1:0] ctrl_lane_cfg;
  logic [NUM_BLOCKS-1:0] ctrl_lane_commit;
  logic [NUM_BLOCKS-1:0] lane_ctrl_commit_ack;
  logic [NUM_BLOCKS-1:0] lane_ctrl_apply;
  logic [NUM_BLOCKS-1:0] ctrl_lane_walk_write;
  logic [4:0] ctrl_lane_walk_index;
  logic [WALK_W-1:0] ctrl_lane_walk_data;
  logic [NUM_BLOCKS-1:0][WALK_W-1:0] lane_ctrl_walk_data;
  kgl_block_state_e [NUM_BLOCKS-1:0] lane_ctrl_state;
  logic [NUM_BLOCKS-1:0][CHANNELS-1:0] lane_ctrl_stuck;
  logic [NUM_BLOCKS-1:0] lane_ctrl_baseline_valid;
  logic [NUM_BLOCKS-1:0] lane_ctrl_idle;
  kgl_lane_events_t [NUM_BLOCKS-1:0] lane_ctrl_events;
  logic [NUM_BLOCKS-1:0] lane_build_hit_valid;
  kgl_hit_t [NUM_BLOCKS-1:0] lane_build_hit;
  logic [NUM_BLOCKS-1:0] lane_egress_snap_valid;
  kgl_snap_desc_t [NUM_BLOCKS-1:0] lane_egress_snap_desc;
  logic [NUM_BLOCKS-1:0] egress_lane_snap_pop;
  logic [NUM_BLOCKS-1:0] egress_lane_snap_read;
  logic [SNAP_ADDR_W-1:0] egress_lane_snap_address;
  logic [NUM_BLOCKS-1:0][63:0] lane_egress_snap_data;

  // Block builder
  logic [NUM_BLOCKS-1:0] ctrl_build_bypass;
  logic [NUM_BLOCKS-1:0][COARSE_OFFSET_W-1:0] ctrl_build_coarse_offset;
  logic [ENERGY_SHIFT_W-1:0] ctrl_build_energy_shift;
  logic ctrl_build_table_valid;
  kgl_table_req_t ctrl_build_table_req;
  logic build_ctrl_table_done;
  logic [31:0] build_ctrl_table_data;
  logic build_admit_single_valid;
  kgl_single_t build_admit_single;
  kgl_single_event_t build_ctrl_event;
  logic build_ctrl_idle;

  // Only the bound checker looks at the per-block empty flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_BLOCKS-1:0] build_ctrl_block_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  // Admission and merge
  kgl_count_t ctrl_admit_horizon;
  kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_admit_share_cfg;
  logic [NUM_BLOCKS-1:0] ctrl_admit_block_clear;
  logic [NUM_BLOCKS-1:0] admit_merge_head_valid;
  kgl_single_t [NUM_BLOCKS-1:0] admit_merge_head;
  logic [NUM_BLOCKS-1:0] admit_merge_pending;
  logic merge_admit_pop_valid;
  logic [BLOCK_W-1:0] merge_admit_pop_block;
  kgl_single_event_t admit_ctrl_event;
  logic admit_ctrl_idle;
  kgl_count_t ctrl_merge_horizon;
  logic merge_casc_single_valid;
  kgl_single_t merge_casc_single;
  logic casc_merge_single_ready;
  kgl_time_t merge_casc_progress;
  logic merge_egress_single_valid;
  kgl_single_t merge_egress_single;
  logic merge_ctrl_idle;

  // Cascade
  kgl_casc_cfg_t ctrl_casc_cfg;
  logic ctrl_casc_idle;
  logic ctrl_casc_restart;
  logic casc_coinc_single_valid;
  kgl_ring_single_t casc_coinc_single;
  logic coinc_casc_single_ready;
  kgl_time_t casc_coinc_progress;
  kgl_gap_t [CASC_GAPS-1:0] casc_coinc_gap;
  kgl_casc_events_t casc_ctrl_events;
  kgl_casc_status_t casc_ctrl_status;
  logic casc_ctrl_idle;

  // Coincidences
  kgl_coinc_cfg_t ctrl_coinc_cfg;
  logic [RING_BLOCKS-1:0][RING_BLOCKS-1:0] ctrl_coinc_pair_map;
  logic coinc_egress_prompt_valid;
  kgl_coinc_t coinc_egress_prompt;
  logic egress_coinc_prompt_ready;
  logic coinc_egress_delayed_valid;
  kgl_coinc_t coinc_egress_delayed;
  logic egress_coinc_delayed_ready;
  kgl_coinc_events_t coinc_ctrl_events;
  logic coinc_ctrl_idle;

  // Egress
  logic [3:0][QUANTUM_W-1:0] ctrl_egress_quantum;
  logic [6:0] ctrl_egress_high_water;
  kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_egress_share_cfg;
  logic [NUM_BLOCKS-1:0] ctrl_egress_singles_enable;
  logic ctrl_egress_frame_valid;
  logic [31:0] ctrl_egress_frame_number;
  kgl_count_t ctrl_egress_frame_time;
  logic egress_ctrl_frame_taken;
  logic egress_ctrl_frame_read;
  logic [BLOCK_W:0] egress_ctrl_frame_word;
  logic [63:0] ctrl_egress_frame_data;
  logic egress_ctrl_singles_drop;
  logic [BLOCK_W-1:0] egress_ctrl_singles_drop_block;

  // Handshake outputs before the reset gate
  logic ctrl_port_pready;
  logic ctrl_port_pslverr;
  logic egress_port_tvalid;
  logic casc_port_tvalid;
  logic casc_port_tready;

  // pprot carries nothing for this slave
  logic [2:0] apb_pprot_unused;

  assign apb_pprot_unused = apb_pprot;

  // Handshakes held low in reset
  // A flop whose reset input is low from power-up without an edge keeps its
  // start value until the first clock edge in simulation. We gate the
  // handshake outputs with the synchronized reset, so they are low for the
  // whole reset even before that edge.
  assign apb_pready = ctrl_port_pready && rst_port_n;
  assign apb_pslverr = ctrl_port_pslverr && rst_port_n;
  assign m_axis_tvalid = egress_port_tvalid && rst_port_n;
  assign m_casc_tvalid = casc_port_tvalid && rst_port_n;
  assign s_casc_tready = casc_port_tready && rst_port_n;

  kgl_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // The port gates take their own synchronizer, so the output paths do not
  // wait for the insertion delay of the chip-wide reset tree. If the two copies
  // resolve a release one cycle apart, nothing changes at the ports, because
  // none of the five handshakes can rise in the first cycle after reset.
  kgl_reset_sync u_port_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_port_n)
  );

  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_lane
    kgl_lane #(
        .SAMPLE_WIDTH(SAMPLE_WIDTH)
    ) u_lane (
        .clk                      (clk),
        .rst_n                    (rst_sync_n),
        .lane_sample              (lane_sample[block*SAMPLE_WIDTH+:SAMPLE_WIDTH]),
        .lane_tag                 (lane_tag[2*block+:2]),
        .lane_valid               (lane_valid[block]),
        .ctrl_lane_time_count     (ctrl_lane_time_count),
        .ctrl_lane_time_step      (ctrl_lane_time_step),
        .ctrl_lane_run            (ctrl_lane_run),
        .ctrl_lane_snapshot_enable(ctrl_lane_snapshot_enable),
        .ctrl_lane_cfg            (ctrl_lane_cfg[block]),
        .ctrl_lane_commit         (ctrl_lane_commit[block]),
        .lane_ctrl_commit_ack     (lane_ctrl_commit_ack[block]),
        .lane_ctrl_apply          (lane_ctrl_apply[block]),
        .ctrl_lane_walk_write     (ctrl_lane_walk_write[block]),
        .ctrl_lane_walk_index     (ctrl_lane_walk_index),
        .ctrl_lane_walk_data      (ctrl_lane_walk_data),
        .lane_ctrl_walk_data      (lane_ctrl_walk_data[block]),
        .lane_ctrl_state          (lane_ctrl_state[block]),
        .lane_ctrl_stuck          (lane_ctrl_stuck[block]),
        .lane_ctrl_baseline_valid (lane_ctrl_baseline_valid[block]),
        .lane_ctrl_idle           (lane_ctrl_idle[block]),
        .lane_ctrl_events         (lane_ctrl_events[block]),
        .lane_build_hit_valid     (lane_build_hit_valid[block]),
        .lane_build_hit           (lane_build_hit[block]),
        .lane_egress_snap_valid   (lane_egress_snap_valid[block]),
        .lane_egress_snap_desc    (lane_egress_snap_desc[block]),
        .egress_lane_snap_pop     (egress_lane_snap_pop[block]),
        .egress_lane_snap_read    (egress_lane_snap_read[block]),
        .egress_lane_snap_address (egress_lane_snap_address),
        .lane_egress_snap_data    (lane_egress_snap_data[block])
    );
  end

  kgl_blockbuild #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_blockbuild (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .lane_build_hit_valid    (lane_build_hit_valid),
      .lane_build_hit          (lane_build_hit),
      .ctrl_build_bypass       (ctrl_build_bypass),
      .ctrl_build_coarse_offset(ctrl_build_coarse_offset),
      .ctrl_build_energy_shift (ctrl_build_energy_shift),
      .ctrl_build_table_valid  (ctrl_build_table_valid),
      .ctrl_build_table_req    (ctrl_build_table_req),
      .build_ctrl_table_done   (build_ctrl_table_done),
      .build_ctrl_table_data   (build_ctrl_table_data),
      .build_admit_single_valid(build_admit_single_valid),
      .build_admit_single      (build_admit_single),
      .build_ctrl_event        (build_ctrl_event),
      .build_ctrl_block_empty  (build_ctrl_block_empty),
      .build_ctrl_idle         (build_ctrl_idle)
  );

  kgl_admit #(
      .NUM_BLOCKS (NUM_BLOCKS),
      .MERGE_DEPTH(MERGE_DEPTH)
  ) u_admit (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ctrl_admit_horizon       (ctrl_admit_horizon),
      .ctrl_admit_share_cfg     (ctrl_admit_share_cfg),
      .ctrl_admit_block_clear   (ctrl_admit_block_clear),
      .build_admit_single_valid (build_admit_single_valid),
      .build_admit_single       (build_admit_single),
      .admit_merge_head_valid   (admit_merge_head_valid),
      .admit_merge_head         (admit_merge_head),
      .admit_merge_pending      (admit_merge_pending),
      .merge_admit_pop_valid    (merge_admit_pop_valid),
      .merge_admit_pop_block    (merge_admit_pop_block),
      .merge_admit_release_valid(merge_egress_single_valid),
      .merge_admit_release_block(merge_egress_single.block),
      .admit_ctrl_event         (admit_ctrl_event),
      .admit_ctrl_idle          (admit_ctrl_idle)
  );

  kgl_merge #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_merge (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ctrl_merge_horizon       (ctrl_merge_horizon),
      .admit_merge_head_valid   (admit_merge_head_valid),
      .admit_merge_head         (admit_merge_head),
      .admit_merge_pending      (admit_merge_pending),
      .merge_admit_pop_valid    (merge_admit_pop_valid),
      .merge_admit_pop_block    (merge_admit_pop_block),
      .merge_coinc_single_valid (merge_casc_single_valid),
      .merge_coinc_single       (merge_casc_single),
      .coinc_merge_single_ready (casc_merge_single_ready),
      .merge_coinc_progress     (merge_casc_progress),
      .merge_egress_single_valid(merge_egress_single_valid),
      .merge_egress_single      (merge_egress_single),
      .merge_ctrl_idle          (merge_ctrl_idle)
  );

  kgl_cascade #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_cascade (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_casc_cfg          (ctrl_casc_cfg),
      .ctrl_coinc_cfg         (ctrl_coinc_cfg),
      .ctrl_casc_time_count   (ctrl_lane_time_count),
      .ctrl_casc_idle         (ctrl_casc_idle),
      .ctrl_casc_restart      (ctrl_casc_restart),
      .merge_casc_single_valid(merge_casc_single_valid),
      .merge_casc_single      (merge_casc_single),
      .casc_merge_single_ready(casc_merge_single_ready),
      .merge_casc_progress    (merge_casc_progress),
      .casc_coinc_single_valid(casc_coinc_single_valid),
      .casc_coinc_single      (casc_coinc_single),
      .coinc_casc_single_ready(coinc_casc_single_ready),
      .casc_coinc_progress    (casc_coinc_progress),
      .casc_coinc_gap         (casc_coinc_gap),
      .m_casc_tdata           (m_casc_tdata),
      .m_casc_tvalid          (casc_port_tvalid),
      .m_casc_tlast           (m_casc_tlast),
      .m_casc_tready          (m_casc_tready),
      .s_casc_tdata           (s_casc_tdata),
      .s_casc_tvalid          (s_casc_tvalid),
      .s_casc_tlast           (s_casc_tlast),
      .s_casc_tready          (casc_port_tready),
      .casc_ctrl_events       (casc_ctrl_events),
      .casc_ctrl_status       (casc_ctrl_status),
      .casc_ctrl_idle         (casc_ctrl_idle)
  );

  kgl_coinc #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_coinc (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .ctrl_coinc_cfg            (ctrl_coinc_cfg),
      .ctrl_coinc_pair_map       (ctrl_coinc_pair_map),
      .casc_coinc_single_valid   (casc_coinc_single_valid),
      .casc_coinc_single         (casc_coinc_single),
      .coinc_casc_single_ready   (coinc_casc_single_ready),
      .casc_coinc_progress       (casc_coinc_progress),
      .casc_coinc_gap            (casc_coinc_gap),
      .coinc_egress_prompt_valid (coinc_egress_prompt_valid),
      .coinc_egress_prompt       (coinc_egress_prompt),
      .egress_coinc_prompt_ready (egress_coinc_prompt_ready),
      .coinc_egress_delayed_valid(coinc_egress_delayed_valid),
      .coinc_egress_delayed      (coinc_egress_delayed),
      .egress_coinc_delayed_ready(egress_coinc_delayed_ready),
      .coinc_ctrl_events         (coinc_ctrl_events),
      .coinc_ctrl_idle           (coinc_ctrl_idle)
  );

  kgl_egress #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_egress (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .ctrl_egress_quantum           (ctrl_egress_quantum),
      .ctrl_egress_high_water        (ctrl_egress_high_water),
      .ctrl_egress_share_cfg         (ctrl_egress_share_cfg),
      .ctrl_egress_singles_enable    (ctrl_egress_singles_enable),
      .coinc_egress_prompt_valid     (coinc_egress_prompt_valid),
      .coinc_egress_prompt           (coinc_egress_prompt),
      .egress_coinc_prompt_ready     (egress_coinc_prompt_ready),
      .coinc_egress_delayed_valid    (coinc_egress_delayed_valid),
      .coinc_egress_delayed          (coinc_egress_delayed),
      .egress_coinc_delayed_ready    (egress_coinc_delayed_ready),
      .merge_egress_single_valid     (merge_egress_single_valid),
      .merge_egress_single           (merge_egress_single),
      .lane_egress_snap_valid        (lane_egress_snap_valid),
      .lane_egress_snap_desc         (lane_egress_snap_desc),
      .egress_lane_snap_pop          (egress_lane_snap_pop),
      .egress_lane_snap_read         (egress_lane_snap_read),
      .egress_lane_snap_address      (egress_lane_snap_address),
      .lane_egress_snap_data         (lane_egress_snap_data),
      .ctrl_egress_frame_valid       (ctrl_egress_frame_valid),
      .ctrl_egress_frame_number      (ctrl_egress_frame_number),
      .ctrl_egress_frame_time        (ctrl_egress_frame_time),
      .egress_ctrl_frame_taken       (egress_ctrl_frame_taken),
      .egress_ctrl_frame_read        (egress_ctrl_frame_read),
      .egress_ctrl_frame_word        (egress_ctrl_frame_word),
      .ctrl_egress_frame_data        (ctrl_egress_frame_data),
      .egress_ctrl_singles_drop      (egress_ctrl_singles_drop),
      .egress_ctrl_singles_drop_block(egress_ctrl_singles_drop_block),
      .m_axis_tdata                  (m_axis_tdata),
      .m_axis_tvalid                 (egress_port_tvalid),
      .m_axis_tlast                  (m_axis_tlast),
      .m_axis_tready                 (m_axis_tready)
  );

  kgl_ctrl #(
      .NUM_BLOCKS  (NUM_BLOCKS),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .MERGE_DEPTH (MERGE_DEPTH)
  ) u_ctrl (
      .clk                           (clk),
      .rst_n                         (rst_sync_n),
      .apb_psel                      (apb_psel),
      .apb_penable                   (apb_penable),
      .apb_pwrite                    (apb_pwrite),
      .apb_paddr                     (apb_paddr),
      .apb_pwdata                    (apb_pwdata),
      .apb_pstrb                     (apb_pstrb),
      .apb_prdata                    (apb_prdata),
      .apb_pready                    (ctrl_port_pready),
      .apb_pslverr                   (ctrl_port_pslverr),
      .sync                          (sync),
      .ctrl_lane_time_count          (ctrl_lane_time_count),
      .ctrl_lane_time_step           (ctrl_lane_time_step),
      .ctrl_lane_run                 (ctrl_lane_run),
      .ctrl_lane_snapshot_enable     (ctrl_lane_snapshot_enable),
      .ctrl_lane_cfg                 (ctrl_lane_cfg),
      .ctrl_lane_commit              (ctrl_lane_commit),
      .lane_ctrl_commit_ack          (lane_ctrl_commit_ack),
      .lane_ctrl_apply               (lane_ctrl_apply),
      .ctrl_lane_walk_write          (ctrl_lane_walk_write),
      .ctrl_lane_walk_index          (ctrl_lane_walk_index),
      .ctrl_lane_walk_data           (ctrl_lane_walk_data),
      .lane_ctrl_walk_data           (lane_ctrl_walk_data),
      .lane_ctrl_state               (lane_ctrl_state),
      .lane_ctrl_stuck               (lane_ctrl_stuck),
      .lane_ctrl_baseline_valid      (lane_ctrl_baseline_valid),
      .lane_ctrl_idle                (lane_ctrl_idle),
      .lane_ctrl_events              (lane_ctrl_events),
      .ctrl_build_bypass             (ctrl_build_bypass),
      .ctrl_build_coarse_offset      (ctrl_build_coarse_offset),
      .ctrl_build_energy_shift       (ctrl_build_energy_shift),
      .ctrl_build_table_valid        (ctrl_build_table_valid),
      .ctrl_build_table_req          (ctrl_build_table_req),
      .build_ctrl_table_done         (build_ctrl_table_done),
      .build_ctrl_table_data         (build_ctrl_table_data),
      .build_ctrl_event              (build_ctrl_event),
      .build_ctrl_idle               (build_ctrl_idle),
      .ctrl_admit_horizon            (ctrl_admit_horizon),
      .ctrl_admit_share_cfg          (ctrl_admit_share_cfg),
      .ctrl_admit_block_clear        (ctrl_admit_block_clear),
      .admit_ctrl_event              (admit_ctrl_event),
      .admit_ctrl_idle               (admit_ctrl_idle),
      .ctrl_merge_horizon            (ctrl_merge_horizon),
      .merge_ctrl_idle               (merge_ctrl_idle),
      .ctrl_coinc_cfg                (ctrl_coinc_cfg),
      .ctrl_coinc_pair_map           (ctrl_coinc_pair_map),
      .coinc_ctrl_events             (coinc_ctrl_events),
      .coinc_ctrl_idle               (coinc_ctrl_idle),
      .ctrl_casc_cfg                 (ctrl_casc_cfg),
      .ctrl_casc_idle                (ctrl_casc_idle),
      .ctrl_casc_restart             (ctrl_casc_restart),
      .casc_ctrl_events              (casc_ctrl_events),
      .casc_ctrl_status              (casc_ctrl_status),
      .casc_ctrl_idle                (casc_ctrl_idle),
      .ctrl_egress_quantum           (ctrl_egress_quantum),
      .ctrl_egress_high_water        (ctrl_egress_high_water),
      .ctrl_egress_share_cfg         (ctrl_egress_share_cfg),
      .ctrl_egress_singles_enable    (ctrl_egress_singles_enable),
      .ctrl_egress_frame_valid       (ctrl_egress_frame_valid),
      .ctrl_egress_frame_number      (ctrl_egress_frame_number),
      .ctrl_egress_frame_time        (ctrl_egress_frame_time),
      .egress_ctrl_frame_taken       (egress_ctrl_frame_taken),
      .egress_ctrl_frame_read        (egress_ctrl_frame_read),
      .egress_ctrl_frame_word        (egress_ctrl_frame_word),
      .ctrl_egress_frame_data        (ctrl_egress_frame_data),
      .egress_ctrl_singles_drop      (egress_ctrl_singles_drop),
      .egress_ctrl_singles_drop_block(egress_ctrl_singles_drop_block)
  );

endmodule
