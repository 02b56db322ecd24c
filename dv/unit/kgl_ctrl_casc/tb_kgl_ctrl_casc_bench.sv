// One kgl_ctrl driven over APB and at its cascade inputs, against a register model
module tb_kgl_ctrl_casc_bench
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS   = 16,
    parameter int unsigned SAMPLE_WIDTH = 14,
    parameter int unsigned MERGE_DEPTH  = 128
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned RING_BLOCKS = 2 * NUM_BLOCKS;
  localparam int unsigned MAP_WORDS = 2 * RING_BLOCKS;
  localparam int unsigned DIGEST_WORDS = 9 + MAP_WORDS;
  // The digest follows a write within one pass and a few cycles of pipeline
  localparam int unsigned DIGEST_SETTLE = DIGEST_WORDS + 4;
  localparam int unsigned ACCESS_LIMIT = 100;

  // Register map, from the interface and cascade specifications
  localparam logic [15:0] ADDRESS_BUILD = 16'h004;
  localparam logic [15:0] ADDRESS_CTRL = 16'h008;
  localparam logic [15:0] ADDRESS_STATUS = 16'h00C;
  localparam logic [15:0] ADDRESS_SYNC_VALUE_LO = 16'h010;
  localparam logic [15:0] ADDRESS_SYNC_VALUE_HI = 16'h014;
  localparam logic [15:0] ADDRESS_COINC_WINDOW = 16'h030;
  localparam logic [15:0] ADDRESS_COINC_DELAY = 16'h034;
  localparam logic [15:0] ADDRESS_COINC_POLICY = 16'h038;
  localparam logic [15:0] ADDRESS_ENERGY_WINDOW = 16'h03C;
  localparam logic [15:0] ADDRESS_ENERGY_SHIFT = 16'h040;
  localparam logic [15:0] ADDRESS_PAIR_MAP = 16'h080;
  localparam logic [15:0] ADDRESS_PROMPTS = 16'h100;
  localparam logic [15:0] ADDRESS_KILLED = 16'h108;
  localparam logic [15:0] ADDRESS_SYNCS_IGNORED = 16'h114;
  localparam logic [15:0] ADDRESS_CASC_CTRL = 16'h200;
  localparam logic [15:0] ADDRESS_CASC_SLACK = 16'h204;
  localparam logic [15:0] ADDRESS_CASC_STATUS = 16'h208;
  localparam logic [15:0] ADDRESS_CASC_TX_SINGLES = 16'h210;
  localparam logic [15:0] ADDRESS_CASC_PAIR_LOST = 16'h228;
  localparam logic [15:0] ADDRESS_CASC_PAIR_MAP = 16'h400;
  localparam int unsigned CASC_COUNTERS = 7;

  typedef enum int {
    KIND_UNMAPPED,
    KIND_RO,
    KIND_RW,
    KIND_RS
  } kind_e;

  // DUT
  logic                                                                 rst_n = 1'b0;
  logic                                                                 apb_psel = 1'b0;
  logic                                                                 apb_penable = 1'b0;
  logic                                                                 apb_pwrite = 1'b0;
  logic                 [                15:0]                          apb_paddr = '0;
  logic                 [                31:0]                          apb_pwdata = '0;
  logic                 [                 3:0]                          apb_pstrb = '0;
  logic                 [                31:0]                          apb_prdata;
  logic                                                                 apb_pready;
  logic                                                                 apb_pslverr;
  logic                                                                 sync = 1'b0;

  kgl_count_t                                                           time_count;
  logic                                                                 time_step;
  logic                                                                 lane_run;
  logic                                                                 lane_snapshot;
  kgl_lane_cfg_t        [      NUM_BLOCKS-1:0]                          lane_cfg;
  logic                 [      NUM_BLOCKS-1:0]                          lane_commit;
  logic                 [      NUM_BLOCKS-1:0]                          walk_write;
  logic                 [                 4:0]                          walk_index;
  logic                 [          WALK_W-1:0]                          walk_data;
  kgl_block_state_e     [      NUM_BLOCKS-1:0]                          lane_state;
  logic                 [      NUM_BLOCKS-1:0]                          build_bypass;
  logic                 [      NUM_BLOCKS-1:0][COARSE_OFFSET_W-1:0]     coarse_offset;
  logic                 [ENERGY_SHIFT_W-1:0]                            energy_shift;
  logic                                                                 table_valid;
  kgl_table_req_t                                                       table_req;
  kgl_count_t                                                           admit_horizon;
  kgl_block_share_cfg_t [      NUM_BLOCKS-1:0]                          admit_share_cfg;
  logic                 [      NUM_BLOCKS-1:0]                          admit_block_clear;
  kgl_count_t                                                           merge_horizon;
  kgl_coinc_cfg_t                                                       coinc_cfg;
  logic                 [     RING_BLOCKS-1:0][    RING_BLOCKS-1:0]     coinc_pair_map;
  kgl_coinc_events_t                                                    coinc_events = '0;
  logic                 [                 3:0][      QUANTUM_W-1:0]     egress_quantum;
  logic                 [                 6:0]                          egress_high_water;
  kgl_block_share_cfg_t [      NUM_BLOCKS-1:0]                          egress_share_cfg;
  logic                 [      NUM_BLOCKS-1:0]                          egress_singles_enable;
  logic                                                                 frame_valid;
  logic                 [                31:0]                          frame_number;
  kgl_count_t                                                           frame_time;
  logic                 [                63:0]                          frame_data;
  kgl_casc_cfg_t                                                        casc_cfg;
  logic                                                                 casc_idle_out;
  logic                                                                 casc_restart;
  kgl_casc_events_t                                                     casc_events = '0;
  kgl_casc_status_t                                                     casc_status = '0;
  logic                                                                 casc_idle_in = 1'b1;

  assign lane_state = '0;

  kgl_ctrl #(
      .NUM_BLOCKS  (NUM_BLOCKS),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .MERGE_DEPTH (MERGE_DEPTH)
  ) u_dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .apb_psel                      (apb_psel),
      .apb_penable                   (apb_penable),
      .apb_pwrite                    (apb_pwrite),
      .apb_paddr                     (apb_paddr),
      .apb_pwdata                    (apb_pwdata),
      .apb_pstrb                     (apb_pstrb),
      .apb_prdata                    (apb_prdata),
      .apb_pready                    (apb_pready),
      .apb_pslverr                   (apb_pslverr),
      .sync                          (sync),
      .ctrl_lane_time_count          (time_count),
      .ctrl_lane_time_step           (time_step),
      .ctrl_lane_run                 (lane_run),
      .ctrl_lane_snapshot_enable     (lane_snapshot),
      .ctrl_lane_cfg                 (lane_cfg),
      .ctrl_lane_commit              (lane_commit),
      .lane_ctrl_commit_ack          ('0),
      .lane_ctrl_apply               ('0),
      .ctrl_lane_walk_write          (walk_write),
      .ctrl_lane_walk_index          (walk_index),
      .ctrl_lane_walk_data           (walk_data),
      .lane_ctrl_walk_data           ('0),
      .lane_ctrl_state               (lane_state),
      .lane_ctrl_stuck               ('0),
      .lane_ctrl_baseline_valid      ('0),
      .lane_ctrl_idle                ('1),
      .lane_ctrl_events              ('0),
      .ctrl_build_bypass             (build_bypass),
      .ctrl_build_coarse_offset      (coarse_offset),
      .ctrl_build_energy_shift       (energy_shift),
      .ctrl_build_table_valid        (table_valid),
      .ctrl_build_table_req          (table_req),
      .build_ctrl_table_done         (1'b0),
      .build_ctrl_table_data         ('0),
      .build_ctrl_event              ('0),
      .build_ctrl_idle               (1'b1),
      .ctrl_admit_horizon            (admit_horizon),
      .ctrl_admit_share_cfg          (admit_share_cfg),
      .ctrl_admit_block_clear        (admit_block_clear),
      .admit_ctrl_event              ('0),
      .admit_ctrl_idle               (1'b1),
      .ctrl_merge_horizon            (merge_horizon),
      .merge_ctrl_idle               (1'b1),
      .ctrl_coinc_cfg                (coinc_cfg),
      .ctrl_coinc_pair_map           (coinc_pair_map),
      .coinc_ctrl_events             (coinc_events),
      .coinc_ctrl_idle               (1'b1),
      .ctrl_casc_cfg                 (casc_cfg),
      .ctrl_casc_idle                (casc_idle_out),
      .ctrl_casc_restart             (casc_restart),
      .casc_ctrl_events              (casc_events),
      .casc_ctrl_status              (casc_status),
      .casc_ctrl_idle                (casc_idle_in),
      .ctrl_egress_quantum           (egress_quantum),
      .ctrl_egress_high_water        (egress_high_water),
      .ctrl_egress_share_cfg         (egress_share_cfg),
      .ctrl_egress_singles_enable    (egress_singles_enable),
      .ctrl_egress_frame_valid       (frame_valid),
      .ctrl_egress_frame_number      (frame_number),
      .ctrl_egress_frame_time        (frame_time),
      .egress_ctrl_frame_taken       (1'b0),
      .egress_ctrl_frame_read        (1'b0),
      .egress_ctrl_frame_word        ('0),
      .ctrl_egress_frame_data        (frame_data),
      .egress_ctrl_singles_drop      (1'b0),
      .egress_ctrl_singles_drop_block('0)
  );

  // Register model
  logic        [31:0] model_run;
  logic        [31:0] model_sync_low;
  logic        [31:0] model_sync_high;
  logic        [31:0] model_window;
  logic        [31:0] model_delay;
  logic        [31:0] model_policy;
  logic        [31:0] model_energy_window;
  logic        [31:0] model_energy_shift;
  logic        [31:0] model_pair_map        [  NUM_BLOCKS];
  logic        [31:0] model_casc_ctrl;
  logic        [31:0] model_slack;
  logic        [31:0] model_casc_map        [   MAP_WORDS];
  logic        [31:0] model_counters        [CASC_COUNTERS];
  logic        [31:0] model_prompts;
  logic        [31:0] model_killed;
  logic        [31:0] model_syncs_ignored;

  // STATUS.IDLE is the registered AND of the idle inputs
  logic               model_idle_q = 1'b1;

  // Digest values the DUT may show: the settled one and every one since
  logic        [15:0] digest_allowed        [          $];
  int unsigned        digest_age = 0;
  logic               digest_check_on = 1'b0;

  int unsigned        errors_checked = 0;
  int unsigned        digest_checks = 0;

  function automatic void fail(input string what);
    $display("FAIL tb_kgl_ctrl_casc: NUM_BLOCKS=%0d: %s at %0t", NUM_BLOCKS, what, $time);
    $fatal(1);
  endfunction

  // CRC-16 of the cascade, polynomial 0x1021, fed from the top bit of each
  // byte, checked below against the published value for "123456789"
  function automatic logic [15:0] reference_crc_byte(input logic [15:0] crc, input logic [7:0] data);
    logic feedback;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      feedback = crc[15] ^ data[bit_index];
      crc = {crc[14:0], 1'b0};
      if (feedback) begin
        crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic logic [15:0] reference_crc_word(input logic [15:0] crc, input logic [31:0] data);
    for (int byte_index = 3; byte_index >= 0; byte_index--) begin
      crc = reference_crc_byte(crc, data[8*byte_index+:8]);
    end
    return crc;
  endfunction

  function automatic logic [31:0] build_value();
    return 32'(NUM_BLOCKS) | (32'(SAMPLE_WIDTH) << 8) | (32'(MERGE_DEPTH) << 16);
  endfunction

  // Settings words in address order
  function automatic logic [15:0] reference_digest();
    logic [15:0] crc;
    crc = 16'hFFFF;
    crc = reference_crc_word(crc, build_value());
    crc = reference_crc_word(crc, model_sync_low);
    crc = reference_crc_word(crc, model_sync_high);
    crc = reference_crc_word(crc, model_window);
    crc = reference_crc_word(crc, model_delay);
    crc = reference_crc_word(crc, model_policy);
    crc = reference_crc_word(crc, model_energy_window);
    crc = reference_crc_word(crc, model_energy_shift);
    crc = reference_crc_word(crc, model_slack);
    for (int word = 0; word < int'(MAP_WORDS); word++) begin
      crc = reference_crc_word(crc, model_casc_map[word]);
    end
    return crc;
  endfunction

  function automatic logic casc_allows(input int unsigned a, input int unsigned b);
    return model_casc_map[2*a+b/32][b%32];
  endfunction

  function automatic logic expected_pair(input int unsigned a, input int unsigned b);
    if (model_casc_ctrl[0]) begin
      return casc_allows(a, b) && casc_allows(b, a);
    end
    return a < NUM_BLOCKS && b < NUM_BLOCKS && model_pair_map[a][b] && model_pair_map[b][a];
  endfunction

  function automatic kind_e register_kind(input logic [15:0] address);
    int unsigned offset;
    offset = 32'(address);
    if (offset >= 'h800) begin
      return KIND_UNMAPPED;
    end else if (offset >= 'h400) begin
      return (offset - 'h400) / 4 < MAP_WORDS ? KIND_RS : KIND_UNMAPPED;
    end else if (offset >= 'h200) begin
      if (offset <= 'h204) begin
        return KIND_RS;
      end else if (offset == 'h208 || (offset >= 'h210 && offset <= 'h228)) begin
        return KIND_RO;
      end
      return KIND_UNMAPPED;
    end else if (offset >= 'h100) begin
      return offset <= 'h114 ? KIND_RO : KIND_UNMAPPED;
    end else if (offset >= 'h080) begin
      return (offset - 'h080) / 4 < NUM_BLOCKS ? KIND_RS : KIND_UNMAPPED;
    end
    unique case (offset)
      'h000, 'h004, 'h00C: return KIND_RO;
      'h008, 'h010, 'h014: return KIND_RW;
      'h030, 'h034, 'h038, 'h03C, 'h040: return KIND_RS;
      default: fail($sformatf("no model of register %03h", offset));
    endcase
    return KIND_UNMAPPED;
  endfunction

  function automatic logic expected_error(input logic write, input logic [15:0] address,
                                          input logic [31:0] data, input logic [3:0] strobe);
    kind_e kind;
    if (address[1:0] != 2'b00) begin
      return 1'b1;
    end
    kind = register_kind(address);
    if (kind == KIND_UNMAPPED) begin
      return 1'b1;
    end
    if (!write) begin
      return 1'b0;
    end
    if (kind == KIND_RO || strobe != 4'hF) begin
      return 1'b1;
    end
    if (address == ADDRESS_COINC_DELAY) begin
      if (data[10:0] == 0 || data[10:0] > 1024 || 64 * int'(data[10:0]) <= 2 * int'(model_window)) begin
        return 1'b1;
      end
    end
    if (address == ADDRESS_COINC_WINDOW && 64 * int'(model_delay) <= 2 * int'(data[7:0])) begin
      return 1'b1;
    end
    if (address == ADDRESS_CASC_SLACK && data[7:0] < 48) begin
      return 1'b1;
    end
    if (kind == KIND_RS && (model_run[0] || !model_idle_q)) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Read value of a register in the model
  function automatic logic [31:0] model_read(input logic [15:0] address);
    int unsigned offset;
    offset = 32'(address);
    if (offset >= 'h400) begin
      return model_casc_map[(offset-'h400)/4];
    end else if (offset >= 'h210 && offset <= 'h228) begin
      return model_counters[(offset-'h210)/4];
    end else if (offset >= 'h080 && offset < 'h100) begin
      return model_pair_map[(offset-'h080)/4];
    end
    unique case (offset)
      'h004: return build_value();
      'h008: return model_run;
      'h00C: return {31'd0, model_idle_q};
      'h010: return model_sync_low;
      'h014: return model_sync_high;
      'h030: return model_window;
      'h034: return model_delay;
      'h038: return model_policy;
      'h03C: return model_energy_window;
      'h040: return model_energy_shift;
      'h100: return model_prompts;
      'h108: return model_killed;
      'h114: return model_syncs_ignored;
      'h200: return model_casc_ctrl;
      'h204: return model_slack;
      'h208: return {29'd0, casc_status.timeout, casc_status.peer_idle, casc_status.split};
      default: fail($sformatf("no read model of register %03h", offset));
    endcase
    return '0;
  endfunction

  function automatic void model_write(input logic [15:0] address, input logic [31:0] data);
    int unsigned offset;
    offset = 32'(address);
    if (offset >= 'h400) begin
      model_casc_map[(offset-'h400)/4] = data;
    end else if (offset >= 'h080 && offset < 'h100) begin
      model_pair_map[(offset-'h080)/4] = data;
    end else begin
      unique case (offset)
        'h008: model_run = data & 32'h7;
        'h010: model_sync_low = data;
        'h014: model_sync_high = data & 32'hFFFF;
        'h030: model_window = data & 32'hFF;
        'h034: model_delay = data & 32'h7FF;
        'h038: model_policy = data & 32'h33;
        'h03C: model_energy_window = data;
        'h040: model_energy_shift = data & 32'hF;
        'h200: model_casc_ctrl = data & 32'h3;
        'h204: model_slack = data & 32'hFF;
        default: fail($sformatf("no write model of register %03h", offset));
      endcase
    end
    digest_allowed.push_back(reference_digest());
    digest_age = 0;
  endfunction

  function automatic void model_reset();
    model_run = '0;
    model_sync_low = '0;
    model_sync_high = '0;
    model_window = 32;
    model_delay = 256;
    model_policy = 'h30;
    model_energy_window = 32'hFFFF_0000;
    model_energy_shift = '0;
    model_casc_ctrl = '0;
    model_slack = 64;
    model_prompts = '0;
    model_killed = '0;
    model_syncs_ignored = '0;
    foreach (model_pair_map[i]) model_pair_map[i] = '1;
    foreach (model_casc_map[i]) model_casc_map[i] = '1;
    foreach (model_counters[i]) model_counters[i] = '0;
    // The digest of the reset values comes one pass after reset
    digest_allowed.delete();
    digest_allowed.push_back('0);
    digest_allowed.push_back(reference_digest());
    digest_age = 0;
  endfunction

  // Every task starts and ends just after a falling edge, where the inputs
  // change and the outputs of the last rising edge are read
  task automatic cycle(input int unsigned count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic apb_access(input logic write, input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic error,
                            output logic [31:0] read_data);
    int unsigned wait_cycles;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = write ? data : 32'($urandom());
    apb_pstrb = write ? strobe : 4'h0;
    cycle();
    apb_penable = 1'b1;
    wait_cycles = 0;
    do begin
      cycle();
      wait_cycles++;
      if (wait_cycles > ACCESS_LIMIT) begin
        fail($sformatf("access to %03h never completed", address));
      end
    end while (!apb_pready);
    // The first access cycle holds the falling edge where penable rises
    if (wait_cycles + 1 != 3) begin
      fail($sformatf("access to %03h completed in access cycle %0d", address, wait_cycles + 1));
    end
    error = apb_pslverr;
    read_data = apb_prdata;
    cycle();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  // An access checked against the model, which takes the write when it is
  // expected to succeed
  task automatic checked_access(input logic write, input logic [15:0] address,
                                input logic [31:0] data, input logic [3:0] strobe = 4'hF);
    logic        error;
    logic        error_expected;
    logic [31:0] read_data;
    logic [31:0] read_expected;
    error_expected = expected_error(write, address, data, strobe);
    read_expected  = (write || error_expected) ? '0 : model_read(address);
    apb_access(write, address, data, strobe, error, read_data);
    errors_checked++;
    if (error != error_expected) begin
      fail($sformatf(
           "%s of %03h data %08h strobe %h: pslverr %0d, expected %0d",
           write ? "write" : "read",
           address,
           data,
           strobe,
           error,
           error_expected
           ));
    end
    if (read_data != read_expected) begin
      fail($sformatf(
           "%s of %03h read %08h, expected %08h",
           write ? "write" : "read",
           address,
           read_data,
           read_expected
           ));
    end
    if (write && !error_expected) begin
      model_write(address, data);
    end
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] data);
    checked_access(1'b1, address, data);
  endtask

  task automatic read_register(input logic [15:0] address);
    checked_access(1'b0, address, 32'd0);
  endtask

  // Settings at the ports
  task automatic check_settings();
    if (casc_cfg.enable != model_casc_ctrl[0] ||
        casc_cfg.position != (model_casc_ctrl[0] && model_casc_ctrl[1]) ||
        32'(casc_cfg.slack) != model_slack) begin
      fail($sformatf(
           "cascade settings enable %0d position %0d slack %0d, expected CASC_CTRL %0h slack %0d",
           casc_cfg.enable,
           casc_cfg.position,
           casc_cfg.slack,
           model_casc_ctrl,
           model_slack
           ));
    end
    if (coinc_cfg.ring_enable != casc_cfg.enable || coinc_cfg.ring_position != casc_cfg.position) begin
      fail("coincidence ring settings differ from the cascade settings");
    end
    for (int a = 0; a < int'(RING_BLOCKS); a++) begin
      for (int b = 0; b < int'(RING_BLOCKS); b++) begin
        if (coinc_pair_map[a][b] != expected_pair(a, b)) begin
          fail($sformatf(
               "pair map [%0d][%0d] is %0d, expected %0d with ENABLE %0d",
               a,
               b,
               coinc_pair_map[a][b],
               expected_pair(a, b),
               model_casc_ctrl[0]
               ));
        end
      end
    end
  endtask

  task automatic check_digest_settled();
    cycle(DIGEST_SETTLE);
    if (casc_cfg.digest != reference_digest()) begin
      fail($sformatf("digest %04h, expected %04h", casc_cfg.digest, reference_digest()));
    end
    digest_checks++;
  endtask

  // Digest monitor: the digest never shows a value that no settings state had
  always @(negedge clk) begin
    if (digest_check_on) begin
      logic known;
      logic [15:0] settled;
      known = 1'b0;
      foreach (digest_allowed[i]) begin
        known = known || digest_allowed[i] == casc_cfg.digest;
      end
      if (!known) begin
        fail($sformatf("digest %04h matches no settings state", casc_cfg.digest));
      end
      digest_age++;
      if (digest_age > DIGEST_SETTLE) begin
        if (casc_cfg.digest != digest_allowed[$]) begin
          fail($sformatf("digest %04h has not settled on %04h", casc_cfg.digest, digest_allowed[$]));
        end
        settled = digest_allowed[$];
        digest_allowed.delete();
        digest_allowed.push_back(settled);
      end
    end
  end

  always @(posedge clk) begin
    model_idle_q <= !rst_n || casc_idle_in;
  end

  task automatic reset_dut();
    digest_check_on = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    sync = 1'b0;
    casc_events = '0;
    coinc_events = '0;
    casc_status = '0;
    casc_idle_in = 1'b1;
    rst_n = 1'b0;
    cycle(3);
    rst_n = 1'b1;
    model_reset();
    digest_check_on = 1'b1;
  endtask

  // Random legal settings
  function automatic logic [15:0] random_digest_address();
    unique case ($urandom_range(9))
      0: return ADDRESS_SYNC_VALUE_LO;
      1: return ADDRESS_SYNC_VALUE_HI;
      2: return ADDRESS_COINC_WINDOW;
      3: return ADDRESS_COINC_DELAY;
      4: return ADDRESS_COINC_POLICY;
      5: return ADDRESS_ENERGY_WINDOW;
      6: return ADDRESS_ENERGY_SHIFT;
      7: return ADDRESS_CASC_SLACK;
      default: return ADDRESS_CASC_PAIR_MAP + 16'(4 * $urandom_range(MAP_WORDS - 1));
    endcase
  endfunction

  function automatic logic [31:0] random_data(input logic [15:0] address);
    logic [31:0] data;
    data = $urandom();
    if ($urandom_range(7) == 0) begin
      return data;
    end
    if (address == ADDRESS_COINC_WINDOW) begin
      data[7:0] = 8'($urandom_range(32 * model_delay - 1 < 255 ? 32 * model_delay - 1 : 255));
    end else if (address == ADDRESS_COINC_DELAY) begin
      data[10:0] = 11'($urandom_range(1024, (2 * model_window) / 64 + 1));
    end else if (address == ADDRESS_CASC_SLACK) begin
      data[7:0] = 8'($urandom_range(255, 48));
    end
    return data;
  endfunction

  // Tests

  task automatic test_crc_reference();
    logic [15:0] crc;
    string text;
    text = "123456789";
    crc  = 16'hFFFF;
    for (int i = 0; i < text.len(); i++) begin
      crc = reference_crc_byte(crc, text[i]);
    end
    if (crc != 16'h29B1) begin
      fail($sformatf("reference CRC of the check string is %04h", crc));
    end
  endtask

  task automatic test_reset_values();
    read_register(ADDRESS_CASC_CTRL);
    read_register(ADDRESS_CASC_SLACK);
    read_register(ADDRESS_CASC_STATUS);
    for (int i = 0; i < int'(CASC_COUNTERS); i++) begin
      read_register(ADDRESS_CASC_TX_SINGLES + 16'(4 * i));
    end
    for (int i = 0; i < int'(MAP_WORDS); i++) begin
      read_register(ADDRESS_CASC_PAIR_MAP + 16'(4 * i));
    end
    check_settings();
    check_digest_settled();
  endtask

  task automatic test_decode();
    logic [15:0] absent[$];
    absent = '{16'h20C, 16'h22C, 16'h230, 16'h3FC, 16'h600, 16'h7FC, 16'h800, 16'hA00, 16'hC04};
    if (MAP_WORDS < 128) begin
      absent.push_back(ADDRESS_CASC_PAIR_MAP + 16'(4 * MAP_WORDS));
    end
    foreach (absent[i]) begin
      checked_access(1'b0, absent[i], 32'd0);
      checked_access(1'b1, absent[i], 32'hFFFF_FFFF);
    end
    checked_access(1'b0, ADDRESS_CASC_SLACK + 16'd2, 32'd0);
    checked_access(1'b1, ADDRESS_CASC_CTRL + 16'd1, 32'd1);
    checked_access(1'b1, ADDRESS_CASC_STATUS, 32'h7);
    for (int i = 0; i < int'(CASC_COUNTERS); i++) begin
      checked_access(1'b1, ADDRESS_CASC_TX_SINGLES + 16'(4 * i), 32'd5);
    end
    checked_access(1'b1, ADDRESS_CASC_SLACK, 32'd100, 4'h1);
    checked_access(1'b1, ADDRESS_CASC_PAIR_MAP, 32'd0, 4'h7);
    read_register(ADDRESS_CASC_SLACK);
    read_register(ADDRESS_CASC_PAIR_MAP);
  endtask

  task automatic test_slack();
    logic [31:0] values[$];
    values = '{32'd48, 32'd255, 32'd47, 32'd0, 32'd100, 32'd1, 32'd64, 32'hFFFF_FF2F, 32'h0000_0130};
    foreach (values[i]) begin
      write_register(ADDRESS_CASC_SLACK, values[i]);
      read_register(ADDRESS_CASC_SLACK);
      check_settings();
    end
  endtask

  task automatic test_status();
    for (int i = 0; i < 8; i++) begin
      casc_status = kgl_casc_status_t'(i);
      cycle(2);
      read_register(ADDRESS_CASC_STATUS);
    end
    casc_status = '0;
  endtask

  // The run bit and the idle status both close the run-static registers
  task automatic test_run_static();
    write_register(ADDRESS_CTRL, 32'd1);
    write_register(ADDRESS_CASC_CTRL, 32'd3);
    write_register(ADDRESS_CASC_SLACK, 32'd77);
    write_register(ADDRESS_CASC_PAIR_MAP + 16'd4, 32'd0);
    check_settings();
    write_register(ADDRESS_CTRL, 32'd0);

    casc_idle_in = 1'b0;
    cycle(2);
    read_register(ADDRESS_STATUS);
    write_register(ADDRESS_CASC_CTRL, 32'd1);
    write_register(ADDRESS_CASC_SLACK, 32'd200);
    write_register(ADDRESS_CASC_PAIR_MAP, 32'd0);
    write_register(ADDRESS_PAIR_MAP, 32'd0);
    check_settings();
    casc_idle_in = 1'b1;
    cycle(2);
    read_register(ADDRESS_STATUS);
    write_register(ADDRESS_CASC_CTRL, 32'd1);
    check_settings();
    write_register(ADDRESS_CASC_CTRL, 32'd0);
  endtask

  // Pair maps and their selection by ENABLE
  task automatic test_pair_map(input int unsigned rounds);
    for (int round = 0; round < int'(rounds); round++) begin
      for (int i = 0; i < int'(NUM_BLOCKS); i++) begin
        if ($urandom_range(1) == 0) begin
          write_register(ADDRESS_PAIR_MAP + 16'(4 * i), $urandom() | $urandom());
        end
      end
      for (int i = 0; i < int'(MAP_WORDS); i++) begin
        if ($urandom_range(1) == 0) begin
          write_register(ADDRESS_CASC_PAIR_MAP + 16'(4 * i), $urandom() | $urandom());
        end
      end
      for (int control = 0; control < 4; control++) begin
        write_register(ADDRESS_CASC_CTRL, 32'(control) | ($urandom() & 32'hFFFF_FFFC));
        read_register(ADDRESS_CASC_CTRL);
        check_settings();
      end
      for (int i = 0; i < int'(MAP_WORDS); i++) begin
        read_register(ADDRESS_CASC_PAIR_MAP + 16'(4 * i));
      end
      for (int i = 0; i < int'(NUM_BLOCKS); i++) begin
        read_register(ADDRESS_PAIR_MAP + 16'(4 * i));
      end
      check_digest_settled();
    end
    write_register(ADDRESS_CASC_CTRL, 32'd0);
  endtask

  // Random writes of the digest settings, some checked when settled, some
  // overtaken by the next write
  task automatic test_digest(input int unsigned writes);
    logic [15:0] address;
    for (int i = 0; i < int'(writes); i++) begin
      address = random_digest_address();
      write_register(address, random_data(address));
      if ($urandom_range(3) == 0) begin
        read_register(address);
      end
      if ($urandom_range(4) == 0) begin
        check_digest_settled();
      end else begin
        cycle($urandom_range(DIGEST_WORDS + 2));
      end
    end
    check_digest_settled();
    read_register(ADDRESS_BUILD);
  endtask

  // Counter events, several per cycle, then a quiet read of every counter
  task automatic test_counters(input int unsigned event_cycles);
    for (int i = 0; i < int'(event_cycles); i++) begin
      casc_events = '{
          tx_single: 1'($urandom()),
          tx_drop: 1'($urandom()),
          rx_single: 1'($urandom()),
          rx_late: 1'($urandom()),
          rx_error: 1'($urandom()),
          rx_lost: ($urandom_range(3) == 0) ? 17'($urandom()) : 17'($urandom_range(2))
      };
      coinc_events = '0;
      coinc_events.withheld = 2'($urandom_range(2));
      coinc_events.prompt = 1'($urandom());
      coinc_events.killed = 2'($urandom_range(2));
      if ($urandom_range(7) == 0) begin
        casc_events = '0;
        coinc_events = '0;
      end
      model_counters[0] += 32'(casc_events.tx_single);
      model_counters[1] += 32'(casc_events.tx_drop);
      model_counters[2] += 32'(casc_events.rx_single);
      model_counters[3] += 32'(casc_events.rx_late);
      model_counters[4] += 32'(casc_events.rx_lost);
      model_counters[5] += 32'(casc_events.rx_error);
      model_counters[6] += 32'(coinc_events.withheld);
      model_prompts += 32'(coinc_events.prompt);
      model_killed += 32'(coinc_events.killed);
      cycle();
    end
    casc_events  = '0;
    coinc_events = '0;
    cycle(4);
    for (int i = 0; i < int'(CASC_COUNTERS); i++) begin
      read_register(ADDRESS_CASC_TX_SINGLES + 16'(4 * i));
    end
    read_register(ADDRESS_PROMPTS);
    read_register(ADDRESS_KILLED);
  endtask

  // CASC_RX_LOST wraps after 2^32 / (2^17 - 1) cycles of the largest loss
  task automatic test_counter_wrap();
    int unsigned wrap_cycles;
    wrap_cycles = 32'((64'd1 << 32) / 64'h1FFFF) + 2;
    casc_events = '0;
    casc_events.rx_lost = '1;
    coinc_events = '0;
    coinc_events.withheld = 2'd2;
    cycle(wrap_cycles);
    model_counters[4] += 32'(wrap_cycles) * 32'h1FFFF;
    model_counters[6] += 32'(wrap_cycles) * 32'd2;
    casc_events  = '0;
    coinc_events = '0;
    cycle(4);
    read_register(ADDRESS_CASC_TX_SINGLES + 16'(4 * 4));
    read_register(ADDRESS_CASC_PAIR_LOST);
  endtask

  // One sync pulse against the rule; peer is PEER_IDLE in the sync cycle
  task automatic sync_pulse(input logic peer);
    logic accept;
    logic [47:0] sync_value;
    casc_status.peer_idle = peer;
    sync = 1'b1;
    accept = !model_run[0] && model_idle_q && (!model_casc_ctrl[0] || peer);
    sync_value = {model_sync_high[15:0], model_sync_low};
    cycle();
    sync = 1'b0;
    if (casc_restart != accept) begin
      fail($sformatf("restart %0d after a sync, expected %0d", casc_restart, accept));
    end
    if (accept && time_count != sync_value) begin
      fail($sformatf("count %012h after an accepted sync, expected %012h", time_count, sync_value));
    end
    if (!accept) begin
      model_syncs_ignored++;
    end
    cycle();
    if (casc_restart) begin
      fail("restart longer than one cycle");
    end
  endtask

  task automatic check_casc_idle();
    if (casc_idle_out != (model_idle_q && !model_run[0])) begin
      fail($sformatf(
           "ctrl_casc_idle %0d with STATUS.IDLE %0d and RUN %0d",
           casc_idle_out,
           model_idle_q,
           model_run[0]
           ));
    end
  endtask

  task automatic test_sync();
    write_register(ADDRESS_SYNC_VALUE_LO, $urandom());
    write_register(ADDRESS_SYNC_VALUE_HI, $urandom());

    // Cascade off: the peer does not matter
    write_register(ADDRESS_CASC_CTRL, 32'd2);
    check_casc_idle();
    sync_pulse(1'b0);
    sync_pulse(1'b1);

    // Cascade on
    write_register(ADDRESS_CASC_CTRL, 32'd1);
    casc_status.peer_idle = 1'b1;
    cycle(3);
    sync_pulse(1'b1);
    sync_pulse(1'b0);
    casc_status.peer_idle = 1'b1;
    cycle(2);
    sync_pulse(1'b0);
    casc_status.peer_idle = 1'b0;
    cycle(2);
    sync_pulse(1'b1);

    // Not idle, then idle again, which STATUS.IDLE shows one cycle later
    casc_idle_in = 1'b0;
    cycle(2);
    check_casc_idle();
    sync_pulse(1'b1);
    casc_idle_in = 1'b1;
    sync_pulse(1'b1);
    check_casc_idle();
    sync_pulse(1'b1);

    // Run set
    write_register(ADDRESS_CTRL, 32'd1);
    cycle(1);
    check_casc_idle();
    sync_pulse(1'b1);
    write_register(ADDRESS_CTRL, 32'd0);
    cycle(1);
    check_casc_idle();
    sync_pulse(1'b1);

    // Random mix
    for (int i = 0; i < 40; i++) begin
      if ($urandom_range(3) == 0) begin
        write_register(ADDRESS_CASC_CTRL, 32'($urandom_range(3)));
      end
      if ($urandom_range(3) == 0) begin
        write_register(ADDRESS_CTRL, 32'($urandom_range(1)));
      end
      casc_idle_in = $urandom_range(3) != 0;
      casc_status.peer_idle = 1'($urandom());
      cycle($urandom_range(3));
      check_casc_idle();
      sync_pulse(1'($urandom()));
    end
    casc_idle_in = 1'b1;
    write_register(ADDRESS_CTRL, 32'd0);
    cycle(4);
    read_register(ADDRESS_SYNCS_IGNORED);
    write_register(ADDRESS_CASC_CTRL, 32'd0);
  endtask

  initial begin
    done = 1'b0;
    test_crc_reference();
    reset_dut();
    cycle(2);
    test_reset_values();
    test_decode();
    test_slack();
    test_status();
    test_run_static();
    test_pair_map(3);
    test_digest(60);
    test_counters(300);
    test_sync();

    // Reset in the middle of a digest pass and the first access after it
    write_register(ADDRESS_CASC_PAIR_MAP, 32'h1234_5678);
    cycle(5);
    reset_dut();
    read_register(ADDRESS_CASC_PAIR_MAP);
    read_register(ADDRESS_CASC_SLACK);
    check_settings();
    check_digest_settled();

    test_counter_wrap();
    test_digest(20);
    check_settings();

    $display("tb_kgl_ctrl_casc: NUM_BLOCKS=%0d: %0d accesses, %0d settled digests checked",
             NUM_BLOCKS, errors_checked, digest_checks);
    done = 1'b1;
  end

endmodule
