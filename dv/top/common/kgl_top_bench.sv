// Top-level bench: kgl_top with lane drivers, APB driver, stream sink and the reference model
module kgl_top_bench
  import kgl_top_tb_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS   = 16,
    parameter int unsigned SAMPLE_WIDTH = 14,
    parameter int unsigned MERGE_DEPTH  = 128,
    parameter bit          RING         = 1'b0
) (
    // Clock of the two-chip bench, unused in single-chip use
    input logic ring_clk,

    // Cascade link
    output logic [63:0] m_casc_tdata,
    output logic        m_casc_tvalid,
    output logic        m_casc_tlast,
    input  logic        m_casc_tready,
    input  logic [63:0] s_casc_tdata,
    input  logic        s_casc_tvalid,
    input  logic        s_casc_tlast,
    output logic        s_casc_tready
);

  localparam int INSTANT_CYCLES = 4;
  localparam longint INSTANT_CYCLES_LONG = 4;
  localparam int CHANNELS = 4;
  localparam int RELEASE_EDGES = 2;
  localparam int ACCESS_CYCLES = 3;
  localparam int TABLE_ACCESS_LIMIT = 64;
  localparam int RESULT_SLOTS = 16;
  localparam longint CUT_GAP_INSTANTS = 48;
  localparam longint unsigned QUIET_STREAM_CYCLES = 4000;
  localparam int IDLE_POLL_LIMIT = 4000;
  localparam int IDLE_POLL_CYCLES = 64;
  localparam int MESSAGE_LIMIT = 100;
  localparam int STREAM_MESSAGE_LIMIT = 30;
  localparam longint unsigned DEFAULT_CYCLE_LIMIT = 4_000_000;
  localparam longint unsigned HASH_PRIME = 64'h0000_0100_0000_01B3;
  localparam int OUTCOME_COUNTERS = 9;
  localparam int CASC_CTRL_ADDRESS = 'h200;
  localparam int CASC_DISABLE_CYCLES = 4;

  typedef enum int {
    LANE_QUIET,
    LANE_WAIT,
    LANE_TRAFFIC,
    LANE_OUT
  } lane_state_e;

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  typedef struct {
    int kind;
    int address;
    int data;
    int strobe;
  } apb_request_t;

  // DUT ports
  logic                               clk;
  logic                               own_clk = 1'b0;
  logic                               rst_n = 1'b1;
  logic [NUM_BLOCKS*SAMPLE_WIDTH-1:0] lane_sample = '0;
  logic [           2*NUM_BLOCKS-1:0] lane_tag = '0;
  logic [             NUM_BLOCKS-1:0] lane_valid = '0;
  logic                               sync = 1'b0;
  logic                               apb_psel = 1'b0;
  logic                               apb_penable = 1'b0;
  logic                               apb_pwrite = 1'b0;
  logic [                       15:0] apb_paddr = '0;
  logic [                       31:0] apb_pwdata = '0;
  logic [                        3:0] apb_pstrb = '0;
  logic [                        2:0] apb_pprot = '0;
  logic [                       31:0] apb_prdata;
  logic                               apb_pready;
  logic                               apb_pslverr;
  logic [                       63:0] m_axis_tdata;
  logic                               m_axis_tvalid;
  logic                               m_axis_tlast;
  logic                               m_axis_tready = 1'b0;

  // The two-chip bench drives one clock into both chips
  if (RING) begin : g_ring_clock
    assign clk = ring_clk;
  end else begin : g_own_clock
    always #1 own_clk = ~own_clk;
    assign clk = own_clk;
  end

  // Reset is asserted by an edge before the first clock, as at power-up
  initial begin
    #0.1 rst_n = 1'b0;
  end

  kgl_top #(
      .NUM_BLOCKS  (NUM_BLOCKS),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .MERGE_DEPTH (MERGE_DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane_sample  (lane_sample),
      .lane_tag     (lane_tag),
      .lane_valid   (lane_valid),
      .sync         (sync),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tready(m_axis_tready),
      .m_casc_tdata (m_casc_tdata),
      .m_casc_tvalid(m_casc_tvalid),
      .m_casc_tlast (m_casc_tlast),
      .m_casc_tready(m_casc_tready),
      .s_casc_tdata (s_casc_tdata),
      .s_casc_tvalid(s_casc_tvalid),
      .s_casc_tlast (s_casc_tlast),
      .s_casc_tready(s_casc_tready)
  );

  // Bench state
  int              model = -1;
  int              quiet_generator = -1;
  int              traffic_generator = -1;
  int              errors = 0;
  int              stream_errors = 0;
  int              stream_message_limit = STREAM_MESSAGE_LIMIT;
  int              messages = 0;
  longint unsigned cycle = 0;
  longint unsigned live_cycles = 0;
  longint unsigned cycle_limit = DEFAULT_CYCLE_LIMIT;
  int              release_edges = 0;
  bit              live = 1'b0;
  int              seed = 1;
  kgl_link         link = new();
  int              skew                                        [  NUM_BLOCKS];
  lane_state_e     lane_state                                  [  NUM_BLOCKS];
  longint unsigned quiet_cycles = 0;
  longint unsigned traffic_cycles = 0;
  int              truth_cursor = 0;
  real             pending_t0                                  [  NUM_BLOCKS] [$];
  real             last_t0                                     [  NUM_BLOCKS];
  longint          injected                                    [  NUM_BLOCKS];
  longint          cut_instant                                 [  NUM_BLOCKS];
  bit              stopping = 1'b0;
  int              forced_cycles = 0;
  int              forced_sample = 0;
  int              forced_tag = 0;
  bit              forced_valid = 1'b0;
  bit              sync_request = 1'b0;
  bit              apb_in_reset = 1'b0;
  bit              check_status_reads = 1'b1;
  int              snapshot_skip_base                          [  NUM_BLOCKS];
  int              singles_skip_base                           [  NUM_BLOCKS];
  string           label = "";

  // Lanes shown later than the traffic source, in cycles (a multiple of 4)
  int              lane_delay                                  [  NUM_BLOCKS] = '{default: 0};
  int              delayed_lane                                [  NUM_BLOCKS] [$];

  // Cascade port
  bit              casc_enable = 1'b0;
  int              casc_disabled_cycles = CASC_DISABLE_CYCLES;
  bit              casc_sending = 1'b0;
  longint unsigned casc_beats_sent = 0;

  // APB driver state
  apb_request_t    apb_queue                                   [           $];
  apb_request_t    apb_current;
  apb_state_e      apb_state = APB_IDLE;
  int              apb_issued = 0;
  int              apb_completed = 0;
  int              apb_access_cycles = 0;
  bit              apb_spanned_reset = 1'b0;
  int              first_cycle_accesses = 0;
  int              result_rtl_error                            [RESULT_SLOTS];
  int              result_rtl_data                             [RESULT_SLOTS];
  int              result_model_error                          [RESULT_SLOTS];
  int              result_model_data                           [RESULT_SLOTS];
  longint unsigned result_cycle                                [RESULT_SLOTS];
  int              register_value                              [int];
  int              model_value                                 [int];

  // Stream sink state
  int              beat_index = 0;
  int              packet_length = 0;
  int              packet_type = 0;
  int              packet_block = 0;
  longint          packet_header = 0;
  longint unsigned beats_seen = 0;
  longint unsigned idle_stream_cycles = 0;
  int              packets                                     [PACKET_TYPES];
  int              singles_delivered                           [  NUM_BLOCKS];
  longint          last_single_time                            [  NUM_BLOCKS];
  bit              has_single                                  [  NUM_BLOCKS];
  longint unsigned class_hash                                  [PACKET_TYPES];
  longint unsigned block_hash                                  [  NUM_BLOCKS];
  int              model_errors_seen = 0;
  int              model_message_length = 0;

  // Bookkeeping and messages

  function automatic void error(input string text);
    errors++;
    if (messages < MESSAGE_LIMIT) begin
      $display("error: %scycle %0d: %s", label, live_cycles, text);
    end else if (messages == MESSAGE_LIMIT) begin
      $display("error: further messages suppressed");
    end
    messages++;
  endfunction

  // Stream mismatches have their own message budget, so they never hide other errors
  function automatic void stream_error(input string text);
    stream_errors++;
    errors++;
    if (stream_errors <= stream_message_limit) begin
      $display("error: %scycle %0d: %s", label, live_cycles, text);
    end
  endfunction

  function automatic void clear_stream();
    beat_index = 0;
    beats_seen = 0;
    for (int t = 0; t < PACKET_TYPES; t++) begin
      packets[t] = 0;
      class_hash[t] = 0;
    end
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      singles_delivered[b] = 0;
      has_single[b] = 1'b0;
      block_hash[b] = 0;
    end
  endfunction

  function automatic longint unsigned mix(input longint unsigned hash, input longint data);
    return (hash ^ longint'(data)) * HASH_PRIME;
  endfunction

  // The model keeps one growing report, so only its new lines are printed
  function automatic void model_mismatch();
    string text;
    text = kgl_dpi_check_message(model);
    if (text.len() > model_message_length) begin
      stream_error(
          $sformatf(
          "stream differs from the model: %s", text.substr(model_message_length, text.len() - 2)));
      model_message_length = text.len();
    end else begin
      stream_error("stream differs from the model");
    end
    model_errors_seen = kgl_dpi_check_errors(model);
  endfunction

  // Stream parser, run on every accepted beat
  function automatic void sink_beat(input longint data, input bit last);
    int model_new_errors;

    if (beat_index == 0) begin
      packet_header = data;
      packet_type   = kgl_seq_packet_type(data);
      packet_length = kgl_seq_packet_length(data);
      packet_block  = kgl_seq_packet_block(data);
      if (packet_type >= PACKET_TYPES) begin
        error($sformatf("unknown packet type %0d, header %016h", packet_type, data));
      end else if (packet_type == PACKET_SNAPSHOT) begin
        if (packet_length < 2 || packet_length > 33) begin
          error($sformatf("snapshot length %0d", packet_length));
        end
      end else if (packet_length != kgl_seq_expected_length(packet_type, NUM_BLOCKS)) begin
        error($sformatf("type %0d packet with length %0d", packet_type, packet_length));
      end
    end

    if (packet_type == PACKET_SINGLE && beat_index == 1 && packet_block < NUM_BLOCKS) begin
      longint time_stamp;
      time_stamp = kgl_seq_single_time(data);
      if (has_single[packet_block] && kgl_seq_time_before(
              last_single_time[packet_block], time_stamp
          ) == 0) begin
        error($sformatf(
              "block %0d single at %0d after %0d",
              packet_block,
              time_stamp,
              last_single_time[packet_block]
              ));
      end
      last_single_time[packet_block] = time_stamp;
      has_single[packet_block] = 1'b1;
    end

    if (packet_type < PACKET_TYPES) begin
      class_hash[packet_type] = mix(class_hash[packet_type], data);
    end
    if (packet_type == PACKET_SINGLE && packet_block < NUM_BLOCKS) begin
      block_hash[packet_block] = mix(block_hash[packet_block], data);
    end

    beat_index++;
    beats_seen++;
    if (last != (beat_index == packet_length)) begin
      error($sformatf(
            "tlast %0b at beat %0d of a packet of %0d beats, header %016h",
            last,
            beat_index,
            packet_length,
            packet_header
            ));
    end
    if (last || beat_index == packet_length) begin
      if (packet_type < PACKET_TYPES) begin
        packets[packet_type]++;
      end
      if (packet_type == PACKET_SINGLE && packet_block < NUM_BLOCKS) begin
        singles_delivered[packet_block]++;
      end
      if (last) begin
        beat_index = 0;
      end
    end

    model_new_errors = kgl_dpi_observe(model, data, int'(last));
    if (model_new_errors != 0) begin
      model_mismatch();
    end
  endfunction

  // Lane sources

  function automatic void read_truth();
    int count;
    count = kgl_wg_truth_count(traffic_generator);
    while (truth_cursor < count) begin
      int block;
      block = kgl_wg_truth_block(traffic_generator, truth_cursor);
      if (block >= 0 && block < NUM_BLOCKS) begin
        pending_t0[block].push_back(kgl_wg_truth_t0(traffic_generator, truth_cursor));
      end
      truth_cursor++;
    end
  endfunction

  // Counts the pulses of a traffic lane up to its instant, and hands the lane
  // back to the quiet source in a gap of the traffic once stopping.
  function automatic void lane_instant(input int b, input longint instant);
    while (pending_t0[b].size() > 0 && pending_t0[b][0] < real'(instant)) begin
      last_t0[b] = pending_t0[b].pop_front();
      injected[b]++;
    end
    if (stopping && last_t0[b] < real'(instant - CUT_GAP_INSTANTS)) begin
      lane_state[b]  = LANE_OUT;
      cut_instant[b] = instant;
    end
  endfunction

  function automatic void drive_lanes();
    logic [NUM_BLOCKS*SAMPLE_WIDTH-1:0] samples;
    logic [2*NUM_BLOCKS-1:0] tags;
    logic [NUM_BLOCKS-1:0] valids;
    longint traffic_index;

    void'(kgl_wg_next_cycle(quiet_generator));
    quiet_cycles++;
    if (traffic_generator >= 0) begin
      void'(kgl_wg_next_cycle(traffic_generator));
      traffic_cycles++;
      read_truth();
    end
    traffic_index = longint'(traffic_cycles) - 1;

    for (int b = 0; b < NUM_BLOCKS; b++) begin
      int source;
      int delayed_word;
      bit delayed;
      source = quiet_generator;
      delayed = 1'b0;
      delayed_word = 0;
      if (traffic_generator >= 0 && lane_delay[b] > 0) begin
        delayed_lane[b].push_back((kgl_wg_lane_valid(traffic_generator, b) << 18) |
                                  (kgl_wg_lane_tag(traffic_generator, b) << 16) |
                                  kgl_wg_lane_sample(traffic_generator, b));
        if (delayed_lane[b].size() > lane_delay[b]) begin
          delayed_word = delayed_lane[b].pop_front();
          delayed = 1'b1;
        end
      end
      if (traffic_generator >= 0) begin
        longint lane_index;
        lane_index = traffic_index - longint'(skew[b]) - longint'(lane_delay[b]);
        if (lane_state[b] == LANE_WAIT && lane_index == 0) begin
          lane_state[b] = LANE_TRAFFIC;
        end
        if (lane_state[b] == LANE_TRAFFIC && lane_index >= 0 &&
            lane_index % INSTANT_CYCLES_LONG == 0) begin
          lane_instant(b, lane_index / INSTANT_CYCLES_LONG);
        end
        if (lane_state[b] == LANE_TRAFFIC) begin
          source = traffic_generator;
        end
      end
      valids[b] = 1'(kgl_wg_lane_valid(source, b));
      tags[2*b+:2] = 2'(kgl_wg_lane_tag(source, b));
      samples[b*SAMPLE_WIDTH+:SAMPLE_WIDTH] = SAMPLE_WIDTH'(kgl_wg_lane_sample(source, b));
      if (source == traffic_generator && delayed) begin
        valids[b] = delayed_word[18];
        tags[2*b+:2] = delayed_word[17:16];
        samples[b*SAMPLE_WIDTH+:SAMPLE_WIDTH] = SAMPLE_WIDTH'(delayed_word[15:0]);
      end
      if (forced_cycles > 0) begin
        valids[b] = forced_valid;
        tags[2*b+:2] = 2'(forced_tag);
        samples[b*SAMPLE_WIDTH+:SAMPLE_WIDTH] = SAMPLE_WIDTH'(forced_sample);
      end
    end
    if (forced_cycles > 0) begin
      forced_cycles--;
    end

    lane_valid <= valids;
    lane_tag <= tags;
    lane_sample <= samples;
  endfunction

  // APB completion, mirrored in the model in the cycle it completes
  function automatic void apb_complete();
    int slot;
    int model_data;
    int model_error;
    int expected_cycles;

    slot = apb_completed % RESULT_SLOTS;
    model_data = 0;
    if (apb_current.kind == ACCESS_WRITE) begin
      model_error =
          kgl_dpi_apb_write(model, apb_current.address, apb_current.data, apb_current.strobe);
    end else begin
      model_error = kgl_dpi_apb_read(model, apb_current.address, model_data);
    end
    result_rtl_error[slot] = int'(apb_pslverr);
    result_rtl_data[slot] = int'(apb_prdata);
    if ((apb_current.kind == ACCESS_WRITE || apb_pslverr) && apb_prdata != '0) begin
      error($sformatf("access to %04h completed with prdata %08h, expected 0",
                      apb_current.address, apb_prdata));
    end
    result_model_error[slot] = model_error;
    result_model_data[slot] = model_data;
    result_cycle[slot] = cycle;
    if (apb_current.kind == ACCESS_WRITE && apb_current.address == CASC_CTRL_ADDRESS &&
        !apb_pslverr) begin
      casc_enable = apb_current.data[0];
      casc_disabled_cycles = 0;
    end

    expected_cycles = apb_spanned_reset ? ACCESS_CYCLES + 1 : ACCESS_CYCLES;
    if (apb_current.address == kgl_seq_global_address("table_data")) begin
      if (apb_access_cycles > TABLE_ACCESS_LIMIT) begin
        error($sformatf("table access took %0d cycles", apb_access_cycles));
      end
    end else if (apb_access_cycles != expected_cycles) begin
      error($sformatf(
            "access to %04h completed in access cycle %0d, expected %0d",
            apb_current.address,
            apb_access_cycles,
            expected_cycles
            ));
    end
    apb_completed++;
  endfunction

  function automatic void apb_drive_request();
    apb_current = apb_queue.pop_front();
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= apb_current.kind == ACCESS_WRITE;
    apb_paddr <= 16'(apb_current.address);
    apb_pwdata <= apb_current.kind == ACCESS_WRITE ? apb_current.data : $urandom();
    apb_pstrb <= apb_current.kind == ACCESS_WRITE ? 4'(apb_current.strobe) : 4'h0;
    apb_pprot <= 3'($urandom_range(7));
    apb_access_cycles = 0;
    apb_spanned_reset = 1'b0;
    apb_state = APB_SETUP;
    if (!live && rst_n && release_edges == RELEASE_EDGES) begin
      first_cycle_accesses++;
    end
  endfunction

  function automatic void apb_step(input bit next_live);
    case (apb_state)
      APB_IDLE: begin
        if (apb_queue.size() > 0 && (next_live || apb_in_reset)) begin
          apb_drive_request();
        end
      end
      APB_SETUP: begin
        apb_penable <= 1'b1;
        apb_state = APB_ACCESS;
      end
      default: ;
    endcase
  endfunction

  // Cycle engine
  always @(posedge clk) begin : engine
    bit beat_taken;
    bit next_live;
    bit sync_slot;
    bit apb_started;

    cycle++;
    apb_started = 1'b0;
    live = rst_n && release_edges == RELEASE_EDGES;
    beat_taken = live && m_axis_tvalid && m_axis_tready;

    if (!live) begin
      if (apb_pready || apb_pslverr) begin
        error("pready or pslverr high before the end of reset");
      end
      if (m_axis_tvalid) begin
        error("tvalid high before the end of reset");
      end
      if (m_casc_tvalid || s_casc_tready) begin
        error($sformatf("m_casc_tvalid %0b and s_casc_tready %0b before the end of reset",
                        m_casc_tvalid, s_casc_tready));
      end
      if (apb_psel) begin
        apb_spanned_reset = 1'b1;
      end
    end
    if (!rst_n) begin
      release_edges = 0;
    end else if (release_edges < RELEASE_EDGES) begin
      release_edges++;
    end
    next_live = rst_n && release_edges == RELEASE_EDGES;

    if (live) begin
      live_cycles++;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        kgl_dpi_lane(model, b, int'(lane_valid[b]), int'(lane_tag[2*b+:2]),
                     int'(lane_sample[b*SAMPLE_WIDTH+:SAMPLE_WIDTH]));
      end
      if (apb_state == APB_ACCESS && apb_psel && apb_penable) begin
        apb_access_cycles++;
        if (apb_pready) begin
          apb_complete();
          if (apb_queue.size() > 0) begin
            apb_drive_request();
            apb_started = 1'b1;
          end else begin
            apb_psel <= 1'b0;
            apb_penable <= 1'b0;
            apb_state = APB_IDLE;
          end
        end
      end
      kgl_dpi_cycle(model, int'(sync));
      casc_cycle();
      if (kgl_dpi_check_errors(model) != model_errors_seen) begin
        model_mismatch();
      end
      if (beat_taken) begin
        sink_beat(longint'(m_axis_tdata), m_axis_tlast);
        idle_stream_cycles = 0;
      end else begin
        idle_stream_cycles++;
      end
    end

    // A request started back to back keeps its setup phase for this cycle
    if (!apb_started) begin
      apb_step(next_live);
    end
    drive_lanes();
    m_axis_tready <= link.next_ready(beat_taken);
    sync_slot = (longint'(quiet_cycles) - 1 - longint'(skew[0])) % INSTANT_CYCLES_LONG ==
        INSTANT_CYCLES_LONG - 1;
    sync <= sync_request && sync_slot;
    if (sync_request && sync_slot) begin
      sync_request = 1'b0;
    end

    if (cycle > cycle_limit) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      $fatal(1);
    end
  end

  // The send side finishes a packet it has started, and a beat decided in
  // the cycle of the write may still come, so the check waits a few cycles.
  function automatic void casc_cycle();
    if (!casc_enable && casc_disabled_cycles < CASC_DISABLE_CYCLES) begin
      casc_disabled_cycles++;
    end
    if (m_casc_tvalid && !casc_enable && casc_disabled_cycles == CASC_DISABLE_CYCLES &&
        !casc_sending) begin
      error("m_casc_tvalid high with the cascade disabled");
    end
    if (m_casc_tvalid) begin
      casc_sending = !(m_casc_tready && m_casc_tlast);
    end
    if (m_casc_tvalid && m_casc_tready) begin
      casc_beats_sent++;
    end
  endfunction

  // Stream rules
  property stream_held;
    @(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tlast
    );
  endproperty

  assert property (stream_held)
  else error("tvalid, tdata or tlast changed while tready was low");

  property casc_held;
    @(posedge clk) disable iff (!rst_n)
    m_casc_tvalid && !m_casc_tready |=>
      m_casc_tvalid && $stable(
        m_casc_tdata
    ) && $stable(
        m_casc_tlast
    );
  endproperty

  assert property (casc_held)
  else error("m_casc_tvalid, tdata or tlast changed while tready was low");

  // Every transfer of the driver starts with a setup phase
  property apb_setup_first;
    @(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pready |=> !apb_penable;
  endproperty

  assert property (apb_setup_first)
  else error("APB access phase without a setup phase");

  function automatic int all_blocks();
    return NUM_BLOCKS == 32 ? -1 : (1 << NUM_BLOCKS) - 1;
  endfunction

  // Set-up, called once at time 0
  task automatic setup(input int test_seed, input longint unsigned limit);
    seed = test_seed;
    cycle_limit = limit;
    model = kgl_dpi_new(NUM_BLOCKS, SAMPLE_WIDTH, MERGE_DEPTH);
    if (model < 0) begin
      $display("FAIL no reference model for this build");
      $fatal(1);
    end
    void'($value$plusargs("stream_messages=%d", stream_message_limit));
    // The block builder checker follows one model, so only the single-chip bench keeps hits
    kgl_dpi_keep_hits(model, RING ? 0 : 1);

    void'(kgl_wg_set_preset("poisson_8m"));
    void'(kgl_wg_set_option("rate=0"));
    stage_generator(seed);
    quiet_generator = kgl_wg_create();
    if (quiet_generator < 0) begin
      $display("FAIL no waveform generator");
      $fatal(1);
    end

    void'(kgl_seq_set("defaults", 0));
    void'(kgl_seq_set("blocks", NUM_BLOCKS));
    void'(kgl_seq_set("width", SAMPLE_WIDTH));
    void'(kgl_seq_set("merge_depth", MERGE_DEPTH));
    void'(kgl_seq_set("mask", all_blocks()));
    void'(kgl_seq_set("energy_shift", SAMPLE_WIDTH - 11));
    knob_plusargs();
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        void'(kgl_seq_set_block(b, $sformatf("pedestal%0d", c),
                                kgl_wg_pedestal(quiet_generator, CHANNELS * b + c)));
      end
      lane_state[b] = LANE_QUIET;
      injected[b] = 0;
      last_t0[b] = -1.0e9;
      delayed_lane[b].delete();
    end
    clear_stream();
  endtask

  // Settings from the command line, for runs outside the suite
  function automatic void knob_plusargs();
    string names[5] = '{"energy_shift", "baseline", "holdoff", "window", "arrival_threshold"};
    int value;
    foreach (names[i]) begin
      if ($value$plusargs({names[i], "=%d"}, value)) begin
        void'(kgl_seq_set(names[i], value));
      end
    end
  endfunction

  function automatic void stage_generator(input int generator_seed);
    string option;
    if ($value$plusargs("generator=%s", option)) begin
      void'(kgl_wg_set_option(option));
    end
    void'(kgl_wg_set_blocks(NUM_BLOCKS));
    void'(kgl_wg_set_width(SAMPLE_WIDTH));
    void'(kgl_wg_set_seed(generator_seed));
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      void'(kgl_wg_set_skew(b, skew[b]));
    end
  endfunction

  // A fresh quiet source, so a run after reset sees the same samples as the first
  task automatic restart_quiet();
    while (quiet_cycles % INSTANT_CYCLES_LONG != 0) @(posedge clk);
    kgl_wg_destroy(quiet_generator);
    void'(kgl_wg_set_preset("poisson_8m"));
    void'(kgl_wg_set_option("rate=0"));
    stage_generator(seed);
    quiet_generator = kgl_wg_create();
    if (traffic_generator >= 0) begin
      kgl_wg_destroy(traffic_generator);
      traffic_generator = -1;
    end
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      lane_state[b] = LANE_QUIET;
      delayed_lane[b].delete();
    end
  endtask

  // Clock and reset

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic assert_reset();
    @(negedge clk);
    rst_n = 1'b0;
    if (kgl_dpi_check_errors(model) != model_errors_seen) begin
      model_mismatch();
    end
    kgl_dpi_reset(model);
    clear_stream();
    casc_enable = 1'b0;
    casc_disabled_cycles = CASC_DISABLE_CYCLES;
    casc_sending = 1'b0;
    model_errors_seen = kgl_dpi_check_errors(model);
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      injected[b] = 0;
      snapshot_skip_base[b] = kgl_dpi_check_skipped(model, CLASS_SNAPSHOT, b);
      singles_skip_base[b] = kgl_dpi_check_skipped(model, CLASS_SINGLES, b);
    end
  endtask

  task automatic release_reset(input int low_cycles);
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic reset_chip(input int low_cycles);
    assert_reset();
    release_reset(low_cycles);
  endtask

  task automatic wait_release();
    while (!(rst_n && release_edges == RELEASE_EDGES)) @(posedge clk);
  endtask

  // One lane value on every lane for the next cycles
  function automatic void force_lanes(input bit valid, input int tag, input int sample,
                                      input int cycles);
    forced_valid = valid;
    forced_tag = tag;
    forced_sample = sample;
    forced_cycles = cycles;
  endfunction

  task automatic pulse_sync();
    sync_request = 1'b1;
    while (sync_request) @(posedge clk);
    @(posedge clk);
  endtask

  // Register access

  // Queues an access and returns its ticket without waiting
  function automatic int apb_post(input int kind, input int address, input int data,
                                  input int strobe);
    apb_request_t request;
    request.kind = kind;
    request.address = address;
    request.data = data;
    request.strobe = strobe;
    apb_queue.push_back(request);
    return apb_issued++;
  endfunction

  task automatic apb_wait(input int ticket, output int rtl_error, output int rtl_data,
                          output int model_error, output int model_data);
    int slot;

    while (apb_completed <= ticket) @(posedge clk);
    slot = ticket % RESULT_SLOTS;
    rtl_error = result_rtl_error[slot];
    rtl_data = result_rtl_data[slot];
    model_error = result_model_error[slot];
    model_data = result_model_data[slot];
  endtask

  // Bench cycle in which the access of a finished ticket completed
  function automatic longint unsigned apb_cycle(input int ticket);
    return result_cycle[ticket%RESULT_SLOTS];
  endfunction

  task automatic apb_access(input int kind, input int address, input int data, input int strobe,
                            output int rtl_error, output int rtl_data, output int model_error,
                            output int model_data);
    apb_wait(apb_post(kind, address, data, strobe), rtl_error, rtl_data, model_error, model_data);
  endtask

  // Compares one finished access with the model and with the intent of its sequence
  function automatic void check_access(
      input int kind, input int address, input int data, input int expect_error, input int check,
      input int rtl_error, input int rtl_data, input int model_error, input int model_data);
    int register_class;
    string what;

    what = kind == ACCESS_WRITE ? $sformatf("write %08h to %04h", data, address) :
        $sformatf("read of %04h", address);
    if (expect_error != EXPECT_MODEL && model_error != expect_error) begin
      error($sformatf(
            "%s: the model gives pslverr %0d, the sequence expects %0d",
            what,
            model_error,
            expect_error
            ));
    end
    if (rtl_error != model_error) begin
      error($sformatf("%s: pslverr %0d, expected %0d", what, rtl_error, model_error));
    end
    if (kind != ACCESS_READ || rtl_error != 0 || model_error != 0) begin
      return;
    end

    register_value[address] = rtl_data;
    model_value[address] = model_data;
    if (check != 0 && rtl_data != data) begin
      error($sformatf("%s: %08h, expected %08h", what, rtl_data, data));
      return;
    end
    register_class = kgl_seq_register_class(address);
    case (register_class)
      REG_ACCEPTED, REG_BUFFER_FULL: begin
        if (kgl_dpi_block_exact(model, kgl_seq_counter_block(address)) == 0) begin
          return;
        end
      end
      REG_SINGLES_LIST_DROP, REG_SNAPSHOT_DROP: return;
      REG_STATUS, REG_BLOCK_STATUS: begin
        if (!check_status_reads) begin
          return;
        end
      end
      default: ;
    endcase
    if (rtl_data != model_data) begin
      error($sformatf("%s: %08h, the model has %08h", what, rtl_data, model_data));
    end
  endfunction

  task automatic run_sequence(input string name);
    int kind;
    int address;
    int data;
    int strobe;
    int expect_error;
    int check;
    int rtl_error;
    int rtl_data;
    int model_error;
    int model_data;

    if (kgl_seq_build(name) < 0) begin
      error($sformatf("no register sequence %s", name));
      return;
    end
    while (kgl_seq_next(
        kind, address, data, strobe, expect_error, check
    ) != 0) begin
      apb_access(kind, address, data, strobe, rtl_error, rtl_data, model_error, model_data);
      check_access(kind, address, data, expect_error, check, rtl_error, rtl_data, model_error,
                   model_data);
    end
  endtask

  task automatic write_register(input int address, input int data, input int expect_error);
    int rtl_error;
    int rtl_data;
    int model_error;
    int model_data;

    apb_access(ACCESS_WRITE, address, data, STROBE_ALL, rtl_error, rtl_data, model_error,
               model_data);
    check_access(ACCESS_WRITE, address, data, expect_error, 0, rtl_error, rtl_data, model_error,
                 model_data);
  endtask

  task automatic read_register(input int address, output int value);
    int rtl_error;
    int model_error;
    int model_data;

    apb_access(ACCESS_READ, address, 0, 0, rtl_error, value, model_error, model_data);
    check_access(ACCESS_READ, address, 0, EXPECT_MODEL, 0, rtl_error, value, model_error,
                 model_data);
  endtask

  // Traffic

  // Options are separated by semicolons, for example "rate=100e3;pair=random"
  task automatic start_traffic(input string preset, input string options, input int traffic_seed);
    int start;

    if (kgl_wg_set_preset(preset) != 0) begin
      error($sformatf("no generator preset %s", preset));
      return;
    end
    start = 0;
    for (int i = 0; i <= options.len(); i++) begin
      if (i == options.len() || options[i] == ";") begin
        if (i > start && kgl_wg_set_option(options.substr(start, i - 1)) != 0) begin
          error($sformatf("bad generator option %s", options.substr(start, i - 1)));
        end
        start = i + 1;
      end
    end
    stage_generator(traffic_seed);

    // The traffic source starts on a quiet-source instant boundary, so both
    // sources show the same tag on every lane.
    while (quiet_cycles % INSTANT_CYCLES_LONG != 0) @(posedge clk);
    if (traffic_generator >= 0) begin
      kgl_wg_destroy(traffic_generator);
    end
    traffic_generator = kgl_wg_create();
    if (traffic_generator < 0) begin
      error("generator refused the traffic settings");
      return;
    end
    traffic_cycles = 0;
    truth_cursor = 0;
    stopping = 1'b0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      pending_t0[b].delete();
      last_t0[b] = -1.0e9;
      lane_state[b] = LANE_WAIT;
      delayed_lane[b].delete();
    end
  endtask

  task automatic stop_traffic();
    bit running;

    stopping = 1'b1;
    do begin
      @(posedge clk);
      running = 1'b0;
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        running |= lane_state[b] == LANE_TRAFFIC || lane_state[b] == LANE_WAIT;
      end
    end while (running);
  endtask

  task automatic run_instants(input int count);
    repeat (count * INSTANT_CYCLES) @(posedge clk);
  endtask

  // Polls STATUS until the chip and the model are both idle
  task automatic wait_idle();
    int status;
    int polls;

    check_status_reads = 1'b0;
    polls = 0;
    do begin
      wait_cycles(IDLE_POLL_CYCLES);
      read_register(kgl_seq_global_address("status"), status);
      polls++;
    end while ((status[0] == 1'b0 || kgl_dpi_idle(
        model
    ) == 0) && polls < IDLE_POLL_LIMIT);
    check_status_reads = 1'b1;
    if (polls == IDLE_POLL_LIMIT) begin
      error($sformatf("not idle: STATUS %08h, model idle %0d", status, kgl_dpi_idle(model)));
    end
  endtask

  task automatic wait_stream_quiet();
    link_profile_e profile;

    profile = link.profile;
    link.set_profile(LINK_FULL);
    while (idle_stream_cycles < QUIET_STREAM_CYCLES) @(posedge clk);
    link.set_profile(profile);
  endtask

  // End of a run: idle, stream drained, model checker closed, counters compared
  task automatic drain_and_check();
    run_sequence("stop");
    wait_idle();
    wait_stream_quiet();
    kgl_dpi_finish(model);
    if (kgl_dpi_check_finish(model) != model_errors_seen) begin
      model_mismatch();
    end
    check_counters();
  endtask

  function automatic int counter_of(input int block, input string name);
    int address;
    address = kgl_seq_counter_address(block, name);
    return register_value.exists(address) ? register_value[address] : 0;
  endfunction

  function automatic int model_counter_of(input int block, input string name);
    int address;
    address = kgl_seq_counter_address(block, name);
    return model_value.exists(address) ? model_value[address] : 0;
  endfunction

  task automatic check_counters();
    register_value.delete();
    model_value.delete();
    run_sequence("counters");
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      int rtl_sum;
      int model_sum;
      rtl_sum   = counter_of(b, "accepted") + counter_of(b, "buffer_full_drop");
      model_sum = model_counter_of(b, "accepted") + model_counter_of(b, "buffer_full_drop");
      if (rtl_sum != model_sum) begin
        error($sformatf(
              "block %0d accepted plus buffer-full %0d, the model has %0d", b, rtl_sum, model_sum));
      end
      check_snapshot_drops(b);
    end
  endtask

  // The model cannot know the packet buffer space, so SNAPSHOT_DROP must equal
  // its own drops plus the snapshots it expected and the stream skipped.
  function automatic void check_snapshot_drops(input int b);
    int skipped;
    skipped = kgl_dpi_check_skipped(model, CLASS_SNAPSHOT, b) - snapshot_skip_base[b];
    if (counter_of(b, "snapshot_drop") != model_counter_of(b, "snapshot_drop") + skipped) begin
      error($sformatf(
            "block %0d SNAPSHOT_DROP %0d, the model has %0d and %0d snapshots were skipped",
            b,
            counter_of(
                b, "snapshot_drop"
            ),
            model_counter_of(
                b, "snapshot_drop"
            ),
            skipped
            ));
    end
  endfunction

  // ACCEPTED against delivered singles-list packets plus SINGLES_LIST_DROP
  function automatic void reconcile_singles(input int mask);
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (((mask >> b) & 1) == 0) begin
        continue;
      end
      if (counter_of(
              b, "accepted"
          ) != singles_delivered[b] + counter_of(
              b, "singles_list_drop"
          )) begin
        error($sformatf(
              "block %0d ACCEPTED %0d, delivered %0d plus SINGLES_LIST_DROP %0d",
              b,
              counter_of(
                  b, "accepted"
              ),
              singles_delivered[b],
              counter_of(
                  b, "singles_list_drop"
              )
              ));
      end
      // A mismatched entry also counts as skipped, so this needs a clean stream.
      // The checker counts skips since it was created, the chip since the last reset.
      if (stream_errors == 0 && kgl_dpi_block_exact(
              model, b
          ) != 0 && kgl_dpi_check_skipped(
              model, CLASS_SINGLES, b
          ) - singles_skip_base[b] != counter_of(
              b, "singles_list_drop"
          )) begin
        error($sformatf(
              "block %0d: %0d singles-list entries missing, SINGLES_LIST_DROP %0d",
              b,
              kgl_dpi_check_skipped(
                  model, CLASS_SINGLES, b
              ) - singles_skip_base[b],
              counter_of(
                  b, "singles_list_drop"
              )
              ));
      end
    end
  endfunction

  // Injected pulses against the outcome counters of every block
  function automatic string outcome_name(input int index);
    case (index)
      0: return "accepted";
      1: return "pileup";
      2: return "drain_loss";
      3: return "admission_drop";
      4: return "buffer_full_drop";
      5: return "late_drop";
      6: return "invalid_energy";
      7: return "disabled_crystal";
      default: return "no_time";
    endcase
  endfunction

  function automatic void check_identity(input bit pileup_only);
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      longint total;
      longint losses;
      total = 0;
      for (int i = 0; i < OUTCOME_COUNTERS; i++) begin
        total += longint'(unsigned'(counter_of(b, outcome_name(i))));
      end
      losses = total - longint'(counter_of(b, "accepted")) - longint'(counter_of(b, "pileup"));
      if (total != injected[b]) begin
        error($sformatf(
              "block %0d: %0d pulses injected, outcome counters sum to %0d", b, injected[b], total
              ));
      end
      if (pileup_only && losses != 0) begin
        error($sformatf("block %0d: %0d losses other than pile-up", b, losses));
      end
    end
  endfunction

  function automatic longint total_injected();
    longint total;
    total = 0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      total += injected[b];
    end
    return total;
  endfunction

  function automatic void print_warnings();
    for (int w = 0; w < WARNINGS; w++) begin
      if (kgl_dpi_warnings(model, w) != 0) begin
        $display("note: model warning %0d raised %0d times", w, kgl_dpi_warnings(model, w));
      end
    end
  endfunction

  task automatic finish(input string name);
    if (kgl_dpi_check_errors(model) != model_errors_seen) begin
      model_mismatch();
    end
    print_warnings();
    $display("stream: %0d singles, %0d prompt, %0d delayed, %0d frame marks, %0d beats",
             packets[PACKET_SINGLE], packets[PACKET_PROMPT], packets[PACKET_DELAYED],
             packets[PACKET_FRAME_MARK], beats_seen);
    if (kgl_dpi_check_errors(model) != 0) begin
      $display("stream checker: %0d mismatches in all", kgl_dpi_check_errors(model));
    end
    if (stream_errors > stream_message_limit) begin
      $display("stream checker: %0d of %0d stream error lines shown", stream_message_limit,
               stream_errors);
    end
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %0d errors, %0d of them in the stream", name, errors, stream_errors);
    end
    $finish;
  endtask

endmodule
