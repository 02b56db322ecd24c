// Control unit: registers, counters, time base and frame marks.
// APB accesses reach the global and per-block register files through a
// pipelined decoder. Settings leave this unit from registers, and the
// per-block commit sequence moves shadow settings to the active copies.
module kgl_ctrl
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS   = 16,
    parameter int unsigned SAMPLE_WIDTH = 14,
    parameter int unsigned MERGE_DEPTH  = 128
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // Scanner sync
    input logic sync,

    // Lanes
    output kgl_count_t ctrl_lane_time_count,
    output logic ctrl_lane_time_step,
    output logic ctrl_lane_run,
    output logic ctrl_lane_snapshot_enable,
    output kgl_lane_cfg_t [NUM_BLOCKS-1:0] ctrl_lane_cfg,
    output logic [NUM_BLOCKS-1:0] ctrl_lane_commit,
    input logic [NUM_BLOCKS-1:0] lane_ctrl_commit_ack,
    input logic [NUM_BLOCKS-1:0] lane_ctrl_apply,
    output logic [NUM_BLOCKS-1:0] ctrl_lane_walk_write,
    output logic [4:0] ctrl_lane_walk_index,
    output logic [WALK_W-1:0] ctrl_lane_walk_data,
    input logic [NUM_BLOCKS-1:0][WALK_W-1:0] lane_ctrl_walk_data,
    input kgl_block_state_e [NUM_BLOCKS-1:0] lane_ctrl_state,
    input logic [NUM_BLOCKS-1:0][CHANNELS-1:0] lane_ctrl_stuck,
    input logic [NUM_BLOCKS-1:0] lane_ctrl_baseline_valid,
    input logic [NUM_BLOCKS-1:0] lane_ctrl_idle,
    input kgl_lane_events_t [NUM_BLOCKS-1:0] lane_ctrl_events,

    // Block builder
    output logic [NUM_BLOCKS-1:0] ctrl_build_bypass,
    output logic [NUM_BLOCKS-1:0][COARSE_OFFSET_W-1:0] ctrl_build_coarse_offset,
    output logic [ENERGY_SHIFT_W-1:0] ctrl_build_energy_shift,
    output logic ctrl_build_table_valid,
    output kgl_table_req_t ctrl_build_table_req,
    input logic build_ctrl_table_done,
    input logic [31:0] build_ctrl_table_data,
    input kgl_single_event_t build_ctrl_event,
    input logic build_ctrl_idle,

    // Admission and merge
    output kgl_count_t ctrl_admit_horizon,
    output kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_admit_share_cfg,
    output logic [NUM_BLOCKS-1:0] ctrl_admit_block_clear,
    input kgl_single_event_t admit_ctrl_event,
    input logic admit_ctrl_idle,
    output kgl_count_t ctrl_merge_horizon,
    input logic merge_ctrl_idle,

    // Coincidences
    output kgl_coinc_cfg_t ctrl_coinc_cfg,
    output logic [2*NUM_BLOCKS-1:0][2*NUM_BLOCKS-1:0] ctrl_coinc_pair_map,
    input kgl_coinc_events_t coinc_ctrl_events,
    input logic coinc_ctrl_idle,

    // Cascade port
    output kgl_casc_cfg_t ctrl_casc_cfg,
    output logic ctrl_casc_idle,
    output logic ctrl_casc_restart,
    input kgl_casc_events_t casc_ctrl_events,
    input kgl_casc_status_t casc_ctrl_status,
    input logic casc_ctrl_idle,

    // Egress
    output logic [3:0][QUANTUM_W-1:0] ctrl_egress_quantum,
    output logic [6:0] ctrl_egress_high_water,
    output kgl_block_share_cfg_t [NUM_BLOCKS-1:0] ctrl_egress_share_cfg,
    output logic [NUM_BLOCKS-1:0] ctrl_egress_singles_enable,
    output logic ctrl_egress_frame_valid,
    output logic [31:0] ctrl_egress_frame_number,
    output kgl_count_t ctrl_egress_frame_time,
    input logic egress_ctrl_frame_taken,
    input logic egress_ctrl_frame_read,
    input logic [BLOCK_W:0] egress_ctrl_frame_word,
    output logic [63:0] ctrl_egress_frame_data,
    input logic egress_ctrl_singles_drop,
    input logic [BLOCK_W-1:0] egress_ctrl_singles_drop_block
);

  // APB request
  logic [8:0] apb_regs_word;
  logic [31:0] apb_regs_wdata;
  logic apb_regs_write;
  logic apb_regs_time_read;
  logic apb_regs_table_step;
  logic [5:0] apb_blocks_word;
  logic [BLOCK_W-1:0] apb_blocks_index;
  logic apb_blocks_write;
  logic [31:0] regs_apb_data;
  logic [31:0] regs_apb_live_data;
  logic [NUM_BLOCKS-1:0][31:0] blocks_apb_data;

  // Global settings
  logic regs_run;
  logic regs_singles;
  logic regs_snapshot;
  kgl_count_t regs_sync_value;
  logic [31:0] regs_frame_period;
  kgl_coinc_cfg_t regs_coinc_cfg;
  logic [NUM_BLOCKS-1:0][NUM_BLOCKS-1:0] regs_pair_map;
  logic [7:0][31:0] regs_casc_settings;
  kgl_table_e regs_table_select;
  logic [BLOCK_W-1:0] regs_table_block;
  logic [TABLE_INDEX_W-1:0] regs_table_index;
  logic [NUM_BLOCKS-1:0] regs_blocks_commit_set;

  // Time base
  kgl_count_t time_count;
  logic time_step;
  kgl_count_t time_count_next;
  kgl_count_t time_horizon;
  logic time_sync_ignored;
  logic time_casc_restart;
  logic time_frame_boundary;
  kgl_count_t time_frame_count;
  logic [31:0] time_frame_number;
  logic [31:0] time_frame_number_next;
  logic time_commit_slot;
  logic time_commit_window;
  logic time_egress_apply;

  // Blocks and counters
  logic [NUM_BLOCKS-1:0][31:0] block_apb_data;
  logic [NUM_BLOCKS-1:0] blocks_regs_commit_pending;
  kgl_block_share_cfg_t [NUM_BLOCKS-1:0] block_share_cfg;
  logic [NUM_BLOCKS-1:0][COARSE_OFFSET_W-1:0] block_coarse_offset;
  logic [NUM_BLOCKS-1:0][31:0] counters_apb_block_data;
  logic [31:0] counters_regs_global_data;
  logic [31:0] counters_casc_data;

  // Cascade
  logic [31:0] casc_regs_data;
  kgl_casc_cfg_t casc_cfg;
  logic [NUM_BLOCKS-1:0][31:0] counters_frame_accepted;
  logic [NUM_BLOCKS-1:0][31:0] counters_frame_pileup;
  logic [NUM_BLOCKS-1:0][31:0] counters_frame_loss;
  logic [NUM_BLOCKS-1:0][31:0] counters_frame_dead_time;

  logic status_idle_q;
  logic [NUM_BLOCKS-1:0] singles_enable_q;

  kgl_ctrl_apb #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_apb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_prdata            (apb_prdata),
      .apb_pready            (apb_pready),
      .apb_pslverr           (apb_pslverr),
      .apb_regs_word         (apb_regs_word),
      .apb_regs_wdata        (apb_regs_wdata),
      .apb_regs_write        (apb_regs_write),
      .apb_regs_time_read    (apb_regs_time_read),
      .apb_regs_table_step   (apb_regs_table_step),
      .apb_blocks_word       (apb_blocks_word),
      .apb_blocks_index      (apb_blocks_index),
      .apb_blocks_write      (apb_blocks_write),
      .regs_apb_data         (regs_apb_data),
      .regs_apb_live_data    (regs_apb_live_data),
      .blocks_apb_data       (blocks_apb_data),
      .regs_apb_run          (regs_run),
      .status_apb_idle       (status_idle_q),
      .regs_apb_coinc_window (regs_coinc_cfg.window),
      .regs_apb_coinc_delay  (regs_coinc_cfg.delay),
      .regs_apb_table_select (regs_table_select),
      .regs_apb_table_block  (regs_table_block),
      .regs_apb_table_index  (regs_table_index),
      .ctrl_lane_walk_write  (ctrl_lane_walk_write),
      .ctrl_lane_walk_index  (ctrl_lane_walk_index),
      .ctrl_lane_walk_data   (ctrl_lane_walk_data),
      .ctrl_build_table_valid(ctrl_build_table_valid),
      .ctrl_build_table_req  (ctrl_build_table_req),
      .build_ctrl_table_done (build_ctrl_table_done),
      .build_ctrl_table_data (build_ctrl_table_data)
  );

  kgl_ctrl_regs #(
      .NUM_BLOCKS  (NUM_BLOCKS),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .MERGE_DEPTH (MERGE_DEPTH)
  ) u_regs (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .apb_regs_write             (apb_regs_write),
      .apb_regs_word              (apb_regs_word),
      .apb_regs_wdata             (apb_regs_wdata),
      .apb_regs_time_read         (apb_regs_time_read),
      .apb_regs_table_step        (apb_regs_table_step),
      .regs_apb_data              (regs_apb_data),
      .regs_apb_live_data         (regs_apb_live_data),
      .status_regs_idle           (status_idle_q),
      .blocks_regs_commit_pending (blocks_regs_commit_pending),
      .time_regs_count_next       (time_count_next),
      .time_regs_frame_number_next(time_frame_number_next),
      .counters_regs_global_data  (counters_regs_global_data),
      .casc_regs_data             (casc_regs_data),
      .lane_ctrl_walk_data        (lane_ctrl_walk_data),
      .time_regs_egress_apply     (time_egress_apply),
      .regs_run                   (regs_run),
      .regs_singles               (regs_singles),
      .regs_snapshot              (regs_snapshot),
      .regs_sync_value            (regs_sync_value),
      .regs_frame_period          (regs_frame_period),
      .regs_coinc_cfg             (regs_coinc_cfg),
      .regs_pair_map              (regs_pair_map),
      .regs_casc_settings         (regs_casc_settings),
      .regs_energy_shift          (ctrl_build_energy_shift),
      .regs_high_water            (ctrl_egress_high_water),
      .regs_quantum               (ctrl_egress_quantum),
      .regs_table_select          (regs_table_select),
      .regs_table_block           (regs_table_block),
      .regs_table_index           (regs_table_index),
      .regs_blocks_commit_set     (regs_blocks_commit_set)
  );

  kgl_ctrl_time u_time (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sync                  (sync),
      .regs_time_run         (regs_run),
      .status_time_idle      (status_idle_q),
      .casc_time_enable      (casc_cfg.enable),
      .casc_time_peer_idle   (casc_ctrl_status.peer_idle),
      .regs_time_sync_value  (regs_sync_value),
      .regs_time_frame_period(regs_frame_period),
      .time_count            (time_count),
      .time_step             (time_step),
      .time_count_next       (time_count_next),
      .time_horizon          (time_horizon),
      .time_sync_ignored     (time_sync_ignored),
      .time_casc_restart     (time_casc_restart),
      .time_frame_boundary   (time_frame_boundary),
      .time_frame_count      (time_frame_count),
      .time_frame_number     (time_frame_number),
      .time_frame_number_next(time_frame_number_next),
      .time_commit_slot      (time_commit_slot),
      .time_commit_window    (time_commit_window),
      .time_egress_apply     (time_egress_apply)
  );

  // Per-block registers and commit sequence
  for (genvar block = 0; block < NUM_BLOCKS; block++) begin : g_block
    logic block_write;

    assign block_write = apb_blocks_write && apb_blocks_index == BLOCK_W'(block);

    kgl_ctrl_block #(
        .NUM_BLOCKS (NUM_BLOCKS),
        .MERGE_DEPTH(MERGE_DEPTH)
    ) u_block (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .apb_block_write          (block_write),
        .apb_block_word           (apb_blocks_word),
        .apb_block_wdata          (apb_regs_wdata),
        .block_apb_data           (block_apb_data[block]),
        .regs_block_commit_set    (regs_blocks_commit_set[block]),
        .time_block_commit_slot   (time_commit_slot),
        .time_block_commit_window (time_commit_window),
        .ctrl_lane_commit         (ctrl_lane_commit[block]),
        .lane_ctrl_commit_ack     (lane_ctrl_commit_ack[block]),
        .lane_ctrl_apply          (lane_ctrl_apply[block]),
        .block_regs_commit_pending(blocks_regs_commit_pending[block]),
        .ctrl_admit_block_clear   (ctrl_admit_block_clear[block]),
        .time_block_egress_apply  (time_egress_apply),
        .lane_ctrl_state          (lane_ctrl_state[block]),
        .lane_ctrl_stuck          (lane_ctrl_stuck[block]),
        .lane_ctrl_baseline_valid (lane_ctrl_baseline_valid[block]),
        .ctrl_lane_cfg            (ctrl_lane_cfg[block]),
        .block_share_cfg          (block_share_cfg[block]),
        .block_coarse_offset      (block_coarse_offset[block])
    );

    // Counters sit in the upper half of the block page
    assign blocks_apb_data[block] = apb_blocks_word[5] ?
        counters_apb_block_data[block] : block_apb_data[block];

    assign ctrl_build_bypass[block] = ctrl_lane_cfg[block].table_bypass;
  end

  kgl_ctrl_counters #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_counters (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .lane_ctrl_events              (lane_ctrl_events),
      .build_ctrl_event              (build_ctrl_event),
      .admit_ctrl_event              (admit_ctrl_event),
      .egress_ctrl_singles_drop      (egress_ctrl_singles_drop),
      .egress_ctrl_singles_drop_block(egress_ctrl_singles_drop_block),
      .coinc_ctrl_events             (coinc_ctrl_events),
      .time_counters_sync_ignored    (time_sync_ignored),
      .casc_ctrl_events              (casc_ctrl_events),
      .apb_counters_block_word       (apb_blocks_word[3:0]),
      .counters_apb_block_data       (counters_apb_block_data),
      .apb_counters_global_word      (apb_regs_word[2:0]),
      .counters_apb_global_data      (counters_regs_global_data),
      .apb_counters_casc_word        (apb_regs_word[3:0]),
      .counters_apb_casc_data        (counters_casc_data),
      .counters_frame_accepted       (counters_frame_accepted),
      .counters_frame_pileup         (counters_frame_pileup),
      .counters_frame_loss           (counters_frame_loss),
      .counters_frame_dead_time      (counters_frame_dead_time)
  );

  kgl_ctrl_casc #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_casc (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_casc_write     (apb_regs_write),
      .apb_casc_word      (apb_regs_word),
      .apb_casc_wdata     (apb_regs_wdata),
      .casc_regs_data     (casc_regs_data),
      .casc_ctrl_status   (casc_ctrl_status),
      .counters_casc_data (counters_casc_data),
      .regs_casc_settings (regs_casc_settings),
      .regs_casc_pair_map (regs_pair_map),
      .ctrl_casc_cfg      (casc_cfg),
      .ctrl_coinc_pair_map(ctrl_coinc_pair_map)
  );

  kgl_ctrl_frame #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_frame (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .time_frame_boundary     (time_frame_boundary),
      .time_frame_count        (time_frame_count),
      .time_frame_number       (time_frame_number),
      .counters_frame_accepted (counters_frame_accepted),
      .counters_frame_pileup   (counters_frame_pileup),
      .counters_frame_loss     (counters_frame_loss),
      .counters_frame_dead_time(counters_frame_dead_time),
      .ctrl_egress_frame_valid (ctrl_egress_frame_valid),
      .ctrl_egress_frame_number(ctrl_egress_frame_number),
      .ctrl_egress_frame_time  (ctrl_egress_frame_time),
      .egress_ctrl_frame_taken (egress_ctrl_frame_taken),
      .egress_ctrl_frame_read  (egress_ctrl_frame_read),
      .egress_ctrl_frame_word  (egress_ctrl_frame_word),
      .ctrl_egress_frame_data  (ctrl_egress_frame_data)
  );

  // Chip idle status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_idle_q <= 1'b1;
    end else begin
      status_idle_q <= &lane_ctrl_idle && build_ctrl_idle && admit_ctrl_idle &&
          merge_ctrl_idle && coinc_ctrl_idle && casc_ctrl_idle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      singles_enable_q <= '0;
    end else begin
      for (int block = 0; block < int'(NUM_BLOCKS); block++) begin
        singles_enable_q[block] <= regs_singles && ctrl_lane_cfg[block].singles_enable;
      end
    end
  end

  assign ctrl_lane_time_count = time_count;
  assign ctrl_lane_time_step = time_step;
  assign ctrl_lane_run = regs_run;
  assign ctrl_lane_snapshot_enable = regs_snapshot;
  assign ctrl_build_coarse_offset = block_coarse_offset;
  assign ctrl_admit_horizon = time_horizon;
  assign ctrl_admit_share_cfg = block_share_cfg;
  assign ctrl_merge_horizon = time_horizon;
  always_comb begin
    ctrl_coinc_cfg = regs_coinc_cfg;
    ctrl_coinc_cfg.ring_enable = casc_cfg.enable;
    ctrl_coinc_cfg.ring_position = casc_cfg.position;
  end
  assign ctrl_egress_share_cfg = block_share_cfg;
  assign ctrl_egress_singles_enable = singles_enable_q;
  assign ctrl_casc_cfg = casc_cfg;
  assign ctrl_casc_idle = status_idle_q && !regs_run;
  assign ctrl_casc_restart = time_casc_restart;

endmodule
