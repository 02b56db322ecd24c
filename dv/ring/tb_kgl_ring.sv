// Two-chip testbench: both chips on one clock, joined by a board link each way
module tb_kgl_ring #(
    parameter int unsigned NUM_BLOCKS   = 16,
    parameter int unsigned SAMPLE_WIDTH = 14,
    parameter int unsigned MERGE_DEPTH  = 128
);
  import kgl_top_tb_pkg::*;

  localparam int CHIPS = 2;
  localparam int CASC_CTRL = 'h200;
  localparam int CASC_SLACK = 'h204;
  localparam int CASC_STATUS = 'h208;
  localparam int CASC_TX_SINGLES = 'h210;
  localparam int CASC_TX_DROP = 'h214;
  localparam int CASC_RX_SINGLES = 'h218;
  localparam int CASC_RX_LATE = 'h21C;
  localparam int CASC_RX_LOST = 'h220;
  localparam int CASC_RX_ERROR = 'h224;
  localparam int CASC_PAIR_LOST = 'h228;
  localparam int CASC_PAIR_MAP = 'h400;
  localparam int STATUS_SPLIT = 0;
  localparam int STATUS_PEER_IDLE = 1;
  localparam int STATUS_TIMEOUT = 2;
  localparam int PEER_IDLE_POLLS = 64;
  localparam int LINK_DRAIN_CYCLES = 1000;

  import "DPI-C" function int kgl_dpi_ring_join(
    input int id0,
    input int id1
  );
  import "DPI-C" function int kgl_dpi_casc_digest(input int id);

  bit          test_started = 1'b0;
  logic        clk = 1'b0;

  // Chip 0 to chip 1 (forward) and back
  logic [63:0] forward_send_tdata;
  logic        forward_send_tvalid;
  logic        forward_send_tlast;
  logic        forward_send_tready;
  logic [63:0] forward_receive_tdata;
  logic        forward_receive_tvalid;
  logic        forward_receive_tlast;
  logic        forward_receive_tready;
  logic [63:0] back_send_tdata;
  logic        back_send_tvalid;
  logic        back_send_tlast;
  logic        back_send_tready;
  logic [63:0] back_receive_tdata;
  logic        back_receive_tvalid;
  logic        back_receive_tlast;
  logic        back_receive_tready;

  always #1 clk = ~clk;

  // Time base counts of the two chips as their models keep them
  longint count0 = 0;
  longint count1 = 0;

  always @(posedge clk) begin
    if (u_chip0.model >= 0 && u_chip1.model >= 0) begin
      count0 <= kgl_dpi_count(u_chip0.model);
      count1 <= kgl_dpi_count(u_chip1.model);
    end
  end

  kgl_top_bench #(
      .NUM_BLOCKS  (NUM_BLOCKS),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .MERGE_DEPTH (MERGE_DEPTH),
      .RING        (1'b1)
  ) u_chip0 (
      .ring_clk     (clk),
      .m_casc_tdata (forward_send_tdata),
      .m_casc_tvalid(forward_send_tvalid),
      .m_casc_tlast (forward_send_tlast),
      .m_casc_tready(forward_send_tready),
      .s_casc_tdata (back_receive_tdata),
      .s_casc_tvalid(back_receive_tvalid),
      .s_casc_tlast (back_receive_tlast),
      .s_casc_tready(back_receive_tready)
  );

  kgl_top_bench #(
      .NUM_BLOCKS  (NUM_BLOCKS),
      .SAMPLE_WIDTH(SAMPLE_WIDTH),
      .MERGE_DEPTH (MERGE_DEPTH),
      .RING        (1'b1)
  ) u_chip1 (
      .ring_clk     (clk),
      .m_casc_tdata (back_send_tdata),
      .m_casc_tvalid(back_send_tvalid),
      .m_casc_tlast (back_send_tlast),
      .m_casc_tready(back_send_tready),
      .s_casc_tdata (forward_receive_tdata),
      .s_casc_tvalid(forward_receive_tvalid),
      .s_casc_tlast (forward_receive_tlast),
      .s_casc_tready(forward_receive_tready)
  );

  kgl_board_link u_forward (
      .clk     (clk),
      .s_tdata (forward_send_tdata),
      .s_tvalid(forward_send_tvalid),
      .s_tlast (forward_send_tlast),
      .s_tready(forward_send_tready),
      .m_tdata (forward_receive_tdata),
      .m_tvalid(forward_receive_tvalid),
      .m_tlast (forward_receive_tlast),
      .m_tready(forward_receive_tready)
  );

  kgl_board_link u_back (
      .clk     (clk),
      .s_tdata (back_send_tdata),
      .s_tvalid(back_send_tvalid),
      .s_tlast (back_send_tlast),
      .s_tready(back_send_tready),
      .m_tdata (back_receive_tdata),
      .m_tvalid(back_receive_tvalid),
      .m_tlast (back_receive_tlast),
      .m_tready(back_receive_tready)
  );

  kgl_casc_monitor #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_monitor0 (
      .clk   (clk),
      .rst_n (u_chip0.rst_n),
      .tdata (forward_send_tdata),
      .tvalid(forward_send_tvalid),
      .tready(forward_send_tready),
      .tlast (forward_send_tlast),
      .count (count0)
  );

  kgl_casc_monitor #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_monitor1 (
      .clk   (clk),
      .rst_n (u_chip1.rst_n),
      .tdata (back_send_tdata),
      .tvalid(back_send_tvalid),
      .tready(back_send_tready),
      .tlast (back_send_tlast),
      .count (count1)
  );

  // Cascade settings of each chip as written, and counters as last read
  bit     enabled        [CHIPS];
  int     casc_counter   [CHIPS] [int];
  int     loss_counters  [5] = '{CASC_TX_DROP, CASC_RX_LATE, CASC_RX_LOST, CASC_RX_ERROR, CASC_PAIR_LOST};

  function automatic bit test_selected(input string name);
    string test;
    return $value$plusargs("test=%s", test) && test == name;
  endfunction

  function automatic int test_seed();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    return seed;
  endfunction

  int     ring_errors = 0;

  function automatic void error(input string text);
    ring_errors++;
    if (ring_errors <= 100) begin
      $display("error: ring: %s", text);
    end
  endfunction

  // Both chips out of reset in the same cycle, with their models joined into one ring
  task automatic setup_ring(input int seed, input longint unsigned limit);
    u_chip0.label = "chip 0: ";
    u_chip1.label = "chip 1: ";
    u_monitor0.name = "link from chip 0";
    u_monitor1.name = "link from chip 1";
    u_chip0.setup(seed, limit);
    u_chip1.setup(seed, limit);
    fork
      u_chip0.reset_chip(4);
      u_chip1.reset_chip(4);
    join
    u_chip0.wait_release();
    u_chip1.wait_release();
    if (kgl_dpi_ring_join(u_chip0.model, u_chip1.model) != 0) begin
      $display("FAIL the reference model joins no ring");
      $fatal(1);
    end
    for (int chip = 0; chip < CHIPS; chip++) begin
      enabled[chip] = 1'b0;
    end
  endtask

  // Register sequences share one queue, so the chips take them in turn
  task automatic sequence_both(input string name);
    u_chip0.run_sequence(name);
    u_chip1.run_sequence(name);
  endtask

  task automatic write_chip(input int chip, input int address, input int data,
                            input int expect_error);
    if (chip == 0) u_chip0.write_register(address, data, expect_error);
    else u_chip1.write_register(address, data, expect_error);
  endtask

  // Against the model's register view
  task automatic read_chip(input int chip, input int address, output int value);
    if (chip == 0) u_chip0.read_register(address, value);
    else u_chip1.read_register(address, value);
  endtask

  // Values the model cannot know: status bits and the counts of dropped packets
  task automatic read_raw(input int chip, input int address, output int value);
    int rtl_error;
    int model_error;
    int model_data;
    if (chip == 0) begin
      u_chip0.apb_access(ACCESS_READ, address, 0, 0, rtl_error, value, model_error, model_data);
    end else begin
      u_chip1.apb_access(ACCESS_READ, address, 0, 0, rtl_error, value, model_error, model_data);
    end
    if (rtl_error != 0) begin
      error($sformatf("chip %0d: read of %04h completed with pslverr", chip, address));
    end
  endtask

  task automatic enable_cascade(input int chip, input bit enable, input int position);
    write_chip(chip, CASC_CTRL, (position << 1) | int'(enable), 0);
    enabled[chip] = enable;
    if (chip == 0) begin
      if (enable) u_monitor0.start(position);
      else u_monitor0.stop();
    end else begin
      if (enable) u_monitor1.start(position);
      else u_monitor1.stop();
    end
  endtask

  // Bit j of ring block i and bit i of ring block j, on both chips so their digests agree
  task automatic allow_ring_pair(input int i, input int j, input bit allow);
    int address;
    int word;
    for (int chip = 0; chip < CHIPS; chip++) begin
      for (int side = 0; side < 2; side++) begin
        int row;
        int column;
        row = side == 0 ? i : j;
        column = side == 0 ? j : i;
        address = CASC_PAIR_MAP + 8 * row + 4 * (column / 32);
        read_chip(chip, address, word);
        word[column%32] = allow;
        write_chip(chip, address, word, 0);
      end
    end
  endtask

  // Waits until each enabled chip hears its peer idle, as the sync rule
  // needs. The chips take new settings in turn, so for a while each sees the
  // other's old digest and shows SPLIT until the next progress packet.
  task automatic wait_peer_idle();
    int status;
    for (int chip = 0; chip < CHIPS; chip++) begin
      int polls;
      if (!enabled[chip] || !enabled[1-chip]) begin
        continue;
      end
      polls = 0;
      do begin
        u_chip0.wait_cycles(64);
        read_raw(chip, CASC_STATUS, status);
        polls++;
      end while ((!status[STATUS_PEER_IDLE] || status[STATUS_SPLIT]) && polls < PEER_IDLE_POLLS);
      if (!status[STATUS_PEER_IDLE]) begin
        error($sformatf("chip %0d: CASC_STATUS %08h without PEER_IDLE", chip, status));
      end
      if (status[STATUS_SPLIT]) begin
        error($sformatf("chip %0d: CASC_STATUS %08h with SPLIT", chip, status));
      end
    end
  endtask

  // One sync for both chips, taken in the same cycle
  task automatic sync_both();
    wait_peer_idle();
    fork
      u_chip0.pulse_sync();
      u_chip1.pulse_sync();
    join
    u_monitor0.restart();
    u_monitor1.restart();

    // A sync may load an earlier count, so the order of each block's singles starts again
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      u_chip0.has_single[b] = 1'b0;
      u_chip1.has_single[b] = 1'b0;
    end
    if (kgl_dpi_count(u_chip0.model) != kgl_dpi_count(u_chip1.model)) begin
      error($sformatf("the models count %0d and %0d after the sync", kgl_dpi_count(
                      u_chip0.model), kgl_dpi_count(u_chip1.model)));
    end
  endtask

  // Traffic from both generators, started in one cycle
  task automatic start_both(input string preset, input string options0, input string options1,
                            input int traffic_seed);
    u_chip0.start_traffic(preset, options0, traffic_seed);
    u_chip1.start_traffic(preset, options1, traffic_seed);
    @(negedge clk);
    if (u_chip0.traffic_cycles != u_chip1.traffic_cycles) begin
      error($sformatf("traffic started %0d cycles apart", longint'(u_chip0.traffic_cycles) -
                      longint'(u_chip1.traffic_cycles)));
    end
  endtask

  task automatic stop_both();
    fork
      u_chip0.stop_traffic();
      u_chip1.stop_traffic();
    join
  endtask

  task automatic wait_idle_both();
    fork
      u_chip0.wait_idle();
      u_chip1.wait_idle();
    join
  endtask

  // End of a run on both chips: idle, streams drained, models closed, counters compared
  task automatic drain_both();
    sequence_both("stop");
    wait_idle_both();

    // A chip can be idle while its last singles are still on the link, so
    // both are asked again once the link latency has passed
    u_chip0.wait_cycles(LINK_DRAIN_CYCLES);
    wait_idle_both();
    fork
      u_chip0.wait_stream_quiet();
      u_chip1.wait_stream_quiet();
    join
    kgl_dpi_finish(u_chip0.model);
    kgl_dpi_finish(u_chip1.model);
    if (kgl_dpi_check_finish(u_chip0.model) != u_chip0.model_errors_seen) begin
      u_chip0.model_mismatch();
    end
    if (kgl_dpi_check_finish(u_chip1.model) != u_chip1.model_errors_seen) begin
      u_chip1.model_mismatch();
    end
    u_chip0.check_counters();
    u_chip1.check_counters();
    read_cascade_counters();
  endtask

  function automatic int accepted_sum(input int chip);
    int total;
    total = 0;
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      total += chip == 0 ? u_chip0.counter_of(b, "accepted") : u_chip1.counter_of(b, "accepted");
    end
    return total;
  endfunction

  // Counters the model predicts are compared by the read itself
  task automatic read_cascade_counters();
    int addresses[7] = '{
        CASC_TX_SINGLES,
        CASC_TX_DROP,
        CASC_RX_SINGLES,
        CASC_RX_LATE,
        CASC_RX_LOST,
        CASC_RX_ERROR,
        CASC_PAIR_LOST
    };
    for (int chip = 0; chip < CHIPS; chip++) begin
      int value;
      foreach (addresses[i]) begin
        if (addresses[i] == CASC_RX_ERROR) begin
          read_raw(chip, addresses[i], value);
        end else begin
          read_chip(chip, addresses[i], value);
        end
        casc_counter[chip][addresses[i]] = value;
      end
      read_raw(chip, CASC_STATUS, value);
      casc_counter[chip][CASC_STATUS] = value;
    end
  endtask

  // Singles sent and numbers skipped, that is singles numbered since ENABLE
  function automatic longint link_numbers(input int chip);
    return chip == 0 ? longint'(u_monitor0.singles + u_monitor0.numbers_skipped) :
        longint'(u_monitor1.singles + u_monitor1.numbers_skipped);
  endfunction

  // Both chips enabled and no beat lost on the links: the balance of each
  // direction, no loss anywhere and every released single sent
  function automatic void check_balance(input string when);
    for (int chip = 0; chip < CHIPS; chip++) begin
      int peer;
      int sent;
      int received;
      peer = 1 - chip;
      sent = casc_counter[chip][CASC_TX_SINGLES];
      received = casc_counter[peer][CASC_RX_SINGLES] + casc_counter[peer][CASC_RX_LATE] +
          casc_counter[peer][CASC_RX_LOST];
      if (sent != received) begin
        error($sformatf("%s: chip %0d sent %0d singles, chip %0d received, late or lost %0d",
                        when, chip, sent, peer, received));
      end
      if (sent != accepted_sum(chip)) begin
        error($sformatf("%s: chip %0d CASC_TX_SINGLES %0d, its blocks accepted %0d", when, chip,
                        sent, accepted_sum(chip)));
      end
      if (longint'(sent) != link_numbers(chip)) begin
        error($sformatf("%s: chip %0d CASC_TX_SINGLES %0d, %0d numbers on its link", when, chip,
                        sent, link_numbers(chip)));
      end
      foreach (loss_counters[i]) begin
        if (casc_counter[chip][loss_counters[i]] != 0) begin
          error($sformatf("%s: chip %0d counter %04h is %0d, expected 0", when, chip,
                          loss_counters[i], casc_counter[chip][loss_counters[i]]));
        end
      end
      if (casc_counter[chip][CASC_STATUS][STATUS_SPLIT]) begin
        error($sformatf("%s: chip %0d shows SPLIT", when, chip));
      end
    end
    if (u_monitor0.digest != kgl_dpi_casc_digest(u_chip0.model) ||
        u_monitor1.digest != kgl_dpi_casc_digest(u_chip1.model)) begin
      error($sformatf("%s: settings digests %04h and %04h, the models have %04h and %04h", when,
                      u_monitor0.digest, u_monitor1.digest, kgl_dpi_casc_digest(u_chip0.model),
                      kgl_dpi_casc_digest(u_chip1.model)));
    end
    $display("%s: chip 0 sent %0d and received %0d singles, chip 1 sent %0d and received %0d",
             when, casc_counter[0][CASC_TX_SINGLES], casc_counter[0][CASC_RX_SINGLES],
             casc_counter[1][CASC_TX_SINGLES], casc_counter[1][CASC_RX_SINGLES]);
  endfunction

  function automatic void set_links(input int latency, input int jitter, input int stall_percent,
                                    input int stall_length);
    u_forward.set_latency(latency, jitter);
    u_back.set_latency(latency, jitter);
    u_forward.set_stalls(stall_percent, stall_length);
    u_back.set_stalls(stall_percent, stall_length);
  endfunction

  task automatic finish_ring(input string name);
    int errors;
    u_chip0.print_warnings();
    u_chip1.print_warnings();
    $display("chip 0 stream: %0d singles, %0d prompt, %0d delayed, %0d beats",
             u_chip0.packets[PACKET_SINGLE], u_chip0.packets[PACKET_PROMPT],
             u_chip0.packets[PACKET_DELAYED], u_chip0.beats_seen);
    $display("chip 1 stream: %0d singles, %0d prompt, %0d delayed, %0d beats",
             u_chip1.packets[PACKET_SINGLE], u_chip1.packets[PACKET_PROMPT],
             u_chip1.packets[PACKET_DELAYED], u_chip1.beats_seen);
    $display("links: %0d and %0d beats delivered, %0d and %0d progress packets",
             u_forward.beats_out, u_back.beats_out, u_monitor0.progress_packets,
             u_monitor1.progress_packets);
    $display("progress sent lags the horizon by up to %0d and %0d samples",
             u_monitor0.largest_lag, u_monitor1.largest_lag);
    errors = u_chip0.errors + u_chip1.errors + u_monitor0.errors + u_monitor1.errors + ring_errors;
    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %0d errors, %0d and %0d of them in the streams, %0d on the links", name,
               errors, u_chip0.stream_errors, u_chip1.stream_errors,
               u_monitor0.errors + u_monitor1.errors);
    end
    $finish;
  endtask

`define KGL_RING_TEST(name) \
  `include `"name.svh`" \
  initial begin \
    if (test_selected(`"name`")) begin \
      test_started = 1'b1; \
      name``_body(); \
    end \
  end

  `KGL_RING_TEST(kgl_top_cascade_union)
  `KGL_RING_TEST(kgl_top_cascade_alternate)
  `KGL_RING_TEST(kgl_top_cascade_disabled)
  `KGL_RING_TEST(kgl_top_cascade_small)
  `KGL_RING_TEST(kgl_top_cascade_large)
  `KGL_RING_TEST(kgl_top_cascade_stall)
  `KGL_RING_TEST(kgl_top_cascade_errors)
  `KGL_RING_TEST(kgl_top_cascade_late_multiple)
  `KGL_RING_TEST(kgl_top_cascade_slack_edge)
  `KGL_RING_TEST(kgl_top_cascade_split)

  initial begin
    string test;
    #1;
    if (!test_started) begin
      if (!$value$plusargs("test=%s", test)) begin
        test = "(none)";
      end
      $display("FAIL tb_kgl_ring: unknown test %s", test);
      $fatal(1);
    end
  end

endmodule
