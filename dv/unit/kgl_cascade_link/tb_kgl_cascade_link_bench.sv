// One send side and one receive side of the other position, joined by a board link model
module tb_kgl_cascade_link_bench
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned DEPTH = 16;
  localparam longint unsigned LINK_CAPACITY = 8;
  localparam int unsigned PROGRESS_READY_LIMIT = 64 + 4;
  localparam longint unsigned PEER_IDLE_CYCLES = 256;
  localparam int unsigned BEHIND_LIMIT = MERGE_BOUND + 24;
  localparam int unsigned START_BEHIND = MERGE_BOUND + 100;
  localparam int unsigned SEARCH_LIMIT = 20_000;
  localparam kgl_count_t START_COUNT = kgl_count_t'(48'hFFFF_FFFF_F000);

  // Send side
  logic                            send_rst_n = 1'b1;
  kgl_casc_cfg_t                   send_cfg;
  logic                            local_idle = 1'b0;
  logic                            release_valid = 1'b0;
  kgl_ring_single_t                release_single = '0;
  kgl_time_t                       progress = '0;
  logic             [        63:0] m_tdata;
  logic                            m_tvalid;
  logic                            m_tlast;
  logic                            m_tready = 1'b0;
  logic                            event_tx_single;
  logic                            event_tx_drop;
  logic                            send_idle;

  // Receive side
  logic                            receive_rst_n = 1'b1;
  kgl_casc_cfg_t                   receive_cfg;
  kgl_count_t                      now = START_COUNT;
  logic                            restart = 1'b0;
  logic             [        63:0] s_tdata = '0;
  logic                            s_tvalid = 1'b0;
  logic                            s_tlast = 1'b0;
  logic                            s_tready;
  logic                            head_valid;
  kgl_ring_single_t                head;
  logic                            head_pop = 1'b0;
  logic                            remote_progress_valid;
  kgl_time_t                       remote_progress;
  kgl_time_t                       stream_bound;
  logic                            gap_valid;
  kgl_time_t                       gap_first;
  kgl_time_t                       gap_last;
  logic                            event_rx_error;
  logic             [CASC_SEQ_W:0] event_rx_lost;
  logic                            split;
  logic                            peer_idle;
  logic                            receive_idle;

  kgl_cascade_send #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_send (
      .clk            (clk),
      .rst_n          (send_rst_n),
      .cfg            (send_cfg),
      .local_idle     (local_idle),
      .release_valid  (release_valid),
      .release_single (release_single),
      .progress       (progress),
      .m_casc_tdata   (m_tdata),
      .m_casc_tvalid  (m_tvalid),
      .m_casc_tlast   (m_tlast),
      .m_casc_tready  (m_tready),
      .event_tx_single(event_tx_single),
      .event_tx_drop  (event_tx_drop),
      .idle           (send_idle)
  );

  kgl_cascade_receive #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_receive (
      .clk                  (clk),
      .rst_n                (receive_rst_n),
      .cfg                  (receive_cfg),
      .now                  (now),
      .restart              (restart),
      .s_casc_tdata         (s_tdata),
      .s_casc_tvalid        (s_tvalid),
      .s_casc_tlast         (s_tlast),
      .s_casc_tready        (s_tready),
      .head_valid           (head_valid),
      .head                 (head),
      .head_pop             (head_pop),
      .remote_progress_valid(remote_progress_valid),
      .remote_progress      (remote_progress),
      .stream_bound         (stream_bound),
      .gap_valid            (gap_valid),
      .gap_first            (gap_first),
      .gap_last             (gap_last),
      .event_rx_error       (event_rx_error),
      .event_rx_lost        (event_rx_lost),
      .split                (split),
      .peer_idle            (peer_idle),
      .idle                 (receive_idle)
  );

  // Stimulus settings, changed by the phases below
  int unsigned     release_percent = 30;
  int unsigned     tie_percent = 10;
  int unsigned     step_max = 96;
  int unsigned     foreign_percent = 0;
  int unsigned     error_percent = 0;
  int unsigned     upstream_stall_percent = 10;
  int unsigned     downstream_stall_percent = 10;
  int unsigned     pop_percent = 80;
  longint unsigned link_latency = 10;
  logic            merge_running = 1'b1;
  int unsigned     send_pause = 0;

  longint unsigned cycle = 0;
  kgl_count_t      now_send = START_COUNT;
  kgl_time_t       next_time;

  // Statistics, for the coverage checks at the end
  longint unsigned stat_released = 0;
  longint unsigned stat_sent = 0;
  longint unsigned stat_drops = 0;
  longint unsigned stat_popped = 0;
  longint unsigned stat_lost = 0;
  longint unsigned stat_errors = 0;
  longint unsigned stat_corrupted = 0;
  longint unsigned stat_gaps = 0;
  longint unsigned stat_start_gaps = 0;
  longint unsigned stat_split_rises = 0;
  longint unsigned stat_ready_low = 0;
  longint unsigned stat_progress = 0;
  longint unsigned stat_peer_idle = 0;
  longint unsigned stat_peer_idle_falls = 0;
  longint unsigned stat_foreign = 0;

  function automatic void fail(input string what);
    $display("FAIL tb_kgl_cascade_link: NUM_BLOCKS=%0d: %s at cycle %0d", NUM_BLOCKS, what, cycle);
    $fatal(1);
  endfunction

  // Check code, CRC-16 0x1021 from 0xFFFF over the header and bits 47:0 of the last beat
  function automatic logic [15:0] check_code(input logic [63:0] header, input logic [63:0] last);
    logic [111:0] bits;
    logic [ 15:0] crc;
    logic         feedback;
    bits = {header, last[47:0]};
    crc  = 16'hFFFF;
    for (int i = 111; i >= 0; i--) begin
      feedback = crc[15] ^ bits[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) begin
        crc = crc ^ 16'h1021;
      end
    end
    return crc;
  endfunction

  function automatic kgl_time_t later(input kgl_time_t a, input kgl_time_t b);
    return time_before(a, b) ? b : a;
  endfunction

  function automatic logic peer_block(input logic [RING_BLOCK_W-1:0] block, input logic position);
    int unsigned first;
    first = (position ? 0 : 1) * NUM_BLOCKS;
    return int'(block) >= int'(first) && int'(block) < int'(first + NUM_BLOCKS);
  endfunction

  // Released singles of every epoch in release order, for the end-to-end check
  kgl_ring_single_t history           [$];
  int unsigned      history_match = 0;

  // ------------------------------------------------------------------
  // Merge model: releases below the sender's horizon and a progress
  // below every single still to come
  always @(posedge clk) begin
    kgl_time_t horizon_time;
    kgl_time_t next;
    kgl_time_t limit;
    logic      fire;

    horizon_time = {now_send - kgl_count_t'(MERGE_BOUND), FRACTION_W'(0)};
    next = next_time;
    fire = merge_running && time_before(next, horizon_time) &&
        ($urandom_range(99) < release_percent);
    release_valid <= fire;
    if (fire) begin
      kgl_ring_single_t single;
      int unsigned      local_block;
      local_block       = $urandom_range(NUM_BLOCKS - 1);
      single.time_stamp = next;
      single.block      = RING_BLOCK_W'((send_cfg.position ? NUM_BLOCKS : 0) + local_block);
      if ($urandom_range(99) < foreign_percent) begin
        single.block = ($urandom_range(1) == 0 || NUM_BLOCKS == 32) ?
            RING_BLOCK_W'((receive_cfg.position ? NUM_BLOCKS : 0) + local_block) :
            RING_BLOCK_W'(2 * NUM_BLOCKS + $urandom_range(63 - 2 * NUM_BLOCKS));
      end
      single.crystal = CRYSTAL_W'($urandom());
      single.energy  = ENERGY_W'($urandom());
      single.flags   = kgl_flags_t'($urandom());
      release_single <= single;
      if ($urandom_range(99) >= tie_percent) begin
        next = next + kgl_time_t'($urandom_range(step_max, 1));
      end
    end else if (time_before(next, {now_send - kgl_count_t'(BEHIND_LIMIT), FRACTION_W'(0)})) begin
      // Far behind: jump close to the horizon, as after a quiet spell
      int unsigned behind;
      behind = MERGE_BOUND + $urandom_range(20);
      next   = {now_send - kgl_count_t'(behind), FRACTION_W'($urandom())};
    end
    next_time <= next;
    if (merge_running) begin
      limit = horizon_time - 1'b1;
      progress <= time_before(next - 1'b1, limit) ? next - 1'b1 : limit;
    end

    // Time bases, one sample every four cycles
    if (cycle % 4 == 3) begin
      now <= now + 1'b1;
      if (send_pause != 0) begin
        send_pause <= send_pause - 1;
      end else begin
        now_send <= now_send + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Board link: latency, stalls, bit flips, tlast flips and dropped beats
  typedef struct {
    logic [63:0]     data;
    logic            last;
    longint unsigned id;
    int unsigned     index;
    logic            corrupt;
    longint unsigned enter;
  } beat_t;

  beat_t           link               [$];
  longint unsigned link_packet_id = 0;
  int unsigned     link_beat = 0;
  int unsigned     fault_kind = 0;
  int unsigned     fault_beat = 0;
  logic            fault = 1'b0;
  beat_t           presented;

  always @(posedge clk) begin
    // Upstream beat
    if (!send_rst_n) begin
      if (link_beat != 0) begin
        link_packet_id = link_packet_id + 1;
      end
      link_beat = 0;
    end else if (m_tvalid && m_tready) begin
      beat_t beat;
      if (link_beat == 0) begin
        fault = $urandom_range(99) < error_percent;
        fault_kind = $urandom_range(2);
        fault_beat = $urandom_range(1);
        if (fault) begin
          stat_corrupted++;
        end
      end
      beat.data = m_tdata;
      beat.last = m_tlast;
      beat.id = link_packet_id;
      beat.index = link_beat;
      beat.corrupt = 1'b0;
      beat.enter = cycle;
      if (fault && fault_beat == link_beat) begin
        beat.corrupt = 1'b1;
        if (fault_kind == 0) begin
          beat.data = beat.data ^ (64'd1 << $urandom_range(63));
        end else if (fault_kind == 1) begin
          beat.last = !beat.last;
        end
      end
      if (!(fault && fault_beat == link_beat && fault_kind == 2)) begin
        link.push_back(beat);
      end
      if (m_tlast) begin
        link_beat = 0;
        link_packet_id = link_packet_id + 1;
      end else begin
        link_beat++;
      end
    end
    m_tready <= (longint'(link.size()) < link_latency + LINK_CAPACITY) && ($urandom_range(
        99
    ) >= upstream_stall_percent);

    // Downstream beat, held until taken
    if (s_tvalid && s_tready) begin
      void'(link.pop_front());
    end
    if (!(s_tvalid && !s_tready)) begin
      if (link.size() != 0 && link[0].enter + link_latency <= cycle && $urandom_range(
              99
          ) >= downstream_stall_percent) begin
        s_tvalid  <= 1'b1;
        s_tdata   <= link[0].data;
        s_tlast   <= link[0].last;
        presented <= link[0];
      end else begin
        s_tvalid <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------
  // Send side checks
  typedef struct {
    logic [CASC_SEQ_W-1:0] number;
    kgl_ring_single_t      single;
    logic                  dropped;
  } numbered_t;

  numbered_t                        waiting                    [$];
  logic                             epoch_active = 1'b0;
  logic                             epoch_first_seen = 1'b0;
  logic            [CASC_SEQ_W-1:0] epoch_number = '0;
  longint unsigned                  epoch_released = 0;
  longint unsigned                  epoch_drops = 0;
  longint unsigned                  epoch_skipped = 0;
  longint unsigned                  epoch_headers = 0;
  longint unsigned                  epoch_history_start = 0;
  logic                             last_progress_known = 1'b0;
  kgl_time_t                        last_progress;
  logic                             previous_valid = 1'b0;
  logic                             previous_ready = 1'b0;
  logic            [          63:0] previous_data;
  logic                             previous_last;
  logic                             previous_enable = 1'b0;
  kgl_casc_cfg_t                    previous_cfg;
  logic                             previous_idle = 1'b0;
  logic                             previous_release = 1'b0;
  int unsigned                      send_beat = 0;
  logic            [          63:0] send_header;
  logic                             send_header_start = 1'b0;
  kgl_casc_cfg_t                    header_cfg;
  logic                             header_idle;
  int unsigned                      ready_since_progress = 0;

  always @(posedge clk) begin
    logic fresh;

    if (!send_rst_n || !send_cfg.enable) begin
      epoch_active = 1'b0;
    end

    if (!send_rst_n) begin
      if (m_tvalid) begin
        fail("m_casc_tvalid high in reset");
      end
      send_beat = 0;
      ready_since_progress = 0;
    end else begin
      // A new epoch starts with numbering from 0
      if (send_cfg.enable && !epoch_active) begin
        epoch_active        = 1'b1;
        epoch_number        = '0;
        epoch_released      = 0;
        epoch_drops         = 0;
        epoch_skipped       = 0;
        epoch_headers       = 0;
        epoch_history_start = longint'(history.size());
        epoch_first_seen    = 1'b0;
        waiting.delete();
        ready_since_progress = 0;
      end

      // Handshake rules
      if (previous_valid && !previous_ready && (!m_tvalid || m_tdata != previous_data ||
                                                m_tlast != previous_last)) begin
        fail("m_casc beat changed before it was taken");
      end
      fresh = m_tvalid && !(previous_valid && !previous_ready) && send_beat == 0;
      if (fresh && !previous_enable) begin
        fail("packet started while ENABLE was clear");
      end
      if (fresh) begin
        header_cfg  = previous_cfg;
        header_idle = previous_idle;
        if (m_tdata[63:60] == 4'd1) begin
          epoch_headers++;
        end
        if (!epoch_first_seen && (m_tdata[63:60] != 4'd2 || !m_tdata[21])) begin
          fail($sformatf(
               "first packet after reset or ENABLE is %h, not a progress packet with START", m_tdata
               ));
        end
        epoch_first_seen = 1'b1;
      end

      // Counter events
      if (event_tx_single != (previous_release && previous_enable)) begin
        fail("CASC_TX_SINGLES event does not follow the release");
      end
      if (event_tx_drop) begin
        longint count;
        count = longint'(epoch_released) - 1 - longint'(epoch_drops) -
            longint'(epoch_headers - (fresh && m_tdata[63:60] == 4'd1));
        if (count != longint'(DEPTH)) begin
          fail($sformatf("single dropped with %0d in the send FIFO", count));
        end
        if (waiting.size() == 0 || !previous_release) begin
          fail("drop without a release");
        end else begin
          waiting[waiting.size()-1].dropped = 1'b1;
        end
        epoch_drops++;
        stat_drops++;
      end

      // Releases of this cycle take the next number
      if (release_valid && send_cfg.enable) begin
        numbered_t entry;
        entry.number  = epoch_number;
        entry.single  = release_single;
        entry.dropped = 1'b0;
        waiting.push_back(entry);
        history.push_back(release_single);
        epoch_number++;
        epoch_released++;
        stat_released++;
      end

      // Period of the progress packets
      if (send_cfg.enable && m_tready) begin
        ready_since_progress++;
        if (ready_since_progress > PROGRESS_READY_LIMIT) begin
          fail("no progress packet within a period");
        end
      end

      // Packet beats
      if (m_tvalid && m_tready) begin
        if (send_beat == 0) begin
          if (m_tlast) begin
            fail("one-beat packet sent");
          end
          send_header = m_tdata;
          send_beat   = 1;
        end else begin
          logic [3:0] kind;
          kind = send_header[63:60];
          if (!m_tlast) begin
            fail("packet longer than two beats sent");
          end
          send_beat = 0;
          if (m_tdata[63:48] != check_code(send_header, m_tdata)) begin
            fail("bad check code sent");
          end
          if (send_header[59:56] != 4'd2 || (kind != 4'd1 && kind != 4'd2)) begin
            fail("bad type or length sent");
          end
          if (kind == 4'd1) begin
            kgl_ring_single_t single;
            logic             found;
            single.time_stamp = {send_header[5:0], m_tdata[47:0]};
            single.block = send_header[39:34];
            single.crystal = send_header[33:26];
            single.flags = send_header[25:22];
            single.energy = send_header[21:6];
            found = 1'b0;
            while (waiting.size() != 0 && !found) begin
              if (waiting[0].number == send_header[55:40]) begin
                found = 1'b1;
                if (waiting[0].single != single) begin
                  fail("single sent with other fields than released");
                end
                if (waiting[0].dropped) begin
                  fail("single sent that was counted as dropped");
                end
              end else begin
                if (!waiting[0].dropped) begin
                  fail($sformatf("single %0d neither sent nor dropped", waiting[0].number));
                end
                epoch_skipped++;
              end
              void'(waiting.pop_front());
            end
            if (!found) begin
              fail($sformatf("single %0d sent that was never released", send_header[55:40]));
            end
            if (last_progress_known && !time_before(last_progress, single.time_stamp)) begin
              fail("single sent at or below an earlier progress");
            end
            stat_sent++;
          end else begin
            kgl_time_t p;
            p = {send_header[5:0], m_tdata[47:0]};
            if (send_header[20:6] != '0) begin
              fail("reserved progress bits set");
            end
            if (send_header[39:24] != header_cfg.digest || send_header[22] != header_cfg.position
                || send_header[23] != header_idle) begin
              fail("progress packet digest, position or IDLE wrong");
            end
            if (send_header[21] && (send_header[55:40] != '0 || epoch_headers != 0 ||
                                    epoch_skipped != 0)) begin
              fail("START after a single was numbered");
            end
            if (!send_header[21] && epoch_released == 0) begin
              fail("START missing before the first single");
            end
            // Numbers below the one carried were sent or dropped
            while (waiting.size() != 0 && waiting[0].number != send_header[55:40]) begin
              if (!waiting[0].dropped) begin
                fail($sformatf(
                     "progress sequence number %0d passes single %0d",
                     send_header[55:40],
                     waiting[0].number
                     ));
              end
              epoch_skipped++;
              void'(waiting.pop_front());
            end
            if (waiting.size() == 0 && send_header[55:40] != epoch_number) begin
              fail("progress sequence number is not the next one");
            end
            foreach (waiting[i]) begin
              if (!waiting[i].dropped && !time_before(p, waiting[i].single.time_stamp)) begin
                fail("progress covers a single still waiting to be sent");
              end
            end
            if (last_progress_known && time_before(p, last_progress)) begin
              fail("progress went backwards");
            end
            if (time_before(progress, p)) begin
              fail("progress above the merge progress");
            end
            last_progress_known = 1'b1;
            last_progress = p;
            ready_since_progress = 0;
            stat_progress++;
          end
        end
      end
    end

    previous_valid   = m_tvalid && send_rst_n;
    previous_ready   = m_tready;
    previous_data    = m_tdata;
    previous_last    = m_tlast;
    previous_enable  = send_cfg.enable;
    previous_cfg     = send_cfg;
    previous_idle    = local_idle;
    previous_release = release_valid && send_rst_n;
  end

  // ------------------------------------------------------------------
  // Receive reference, stepped once per cycle in the receiver's own timing:
  // a packet acts two cycles after its last beat is taken and its results
  // show one cycle later
  typedef struct {
    longint unsigned due;
    logic [63:0]     header;
    logic [63:0]     last;
    int unsigned     beats;
    logic            reserved;
    logic            clean;
  } packet_t;

  packet_t                           pending                   [$];
  kgl_ring_single_t                  expected_head             [$];
  int unsigned                       gather_beats = 0;
  logic             [          63:0] gather_header;
  logic                              gather_single = 1'b0;
  logic                              gather_clean = 1'b1;
  longint unsigned                   gather_id = 0;
  logic                              r_enable = 1'b0;
  logic                              r_clear_pending = 1'b0;
  kgl_time_t                         r_clear_horizon = '0;
  logic                              r_expected_valid = 1'b0;
  logic             [CASC_SEQ_W-1:0] r_expected = '0;
  logic                              r_split = 1'b0;
  logic                              r_progress_valid = 1'b0;
  kgl_time_t                         r_progress = '0;
  kgl_time_t                         r_progress_next = '0;
  kgl_time_t                         r_single_time = '0;
  logic                              r_peer_idle_bit = 1'b0;
  longint unsigned                   r_silence = 0;
  logic                              r_error = 1'b0;
  logic             [  CASC_SEQ_W:0] r_lost = '0;
  logic                              r_gap = 1'b0;
  kgl_time_t                         r_gap_first;
  kgl_time_t                         r_gap_last;
  logic                              r_ready = 1'b0;
  logic                              r_in_reset = 1'b1;
  kgl_count_t                        now_1 = START_COUNT;
  kgl_count_t                        now_2 = START_COUNT;
  logic                              previous_split = 1'b0;
  logic                              previous_peer_idle = 1'b0;
  longint unsigned                   segment_lost = 0;
  longint unsigned                   segment_popped = 0;

  function automatic kgl_time_t r_bound();
    return later(r_single_time, r_progress_next);
  endfunction

  function automatic int unsigned r_reserved();
    int unsigned count;
    count = (gather_beats != 0 && gather_single) ? 1 : 0;
    foreach (pending[i]) begin
      count += pending[i].reserved;
    end
    return count;
  endfunction

  task automatic r_open_gap(input kgl_time_t first, input kgl_time_t last);
    r_gap = 1'b1;
    r_gap_first = first;
    r_gap_last = last;
    stat_gaps++;
  endtask

  task automatic r_packet(input packet_t packet);
    logic [3:0] kind;
    logic good;
    logic [CASC_SEQ_W-1:0] number;
    logic [CASC_SEQ_W-1:0] missing;
    kgl_time_t t;
    kgl_time_t bound;
    kind = packet.header[63:60];
    good = packet.beats == 2 && packet.header[59:56] == 4'd2 && (kind == 4'd1 || kind == 4'd2) &&
        packet.last[63:48] == check_code(packet.header, packet.last);
    if (good != packet.clean) begin
      fail($sformatf("reference check %0d but link says clean %0d", good, packet.clean));
    end
    if (!receive_cfg.enable || !good) begin
      r_error = 1'b1;
      return;
    end
    number  = packet.header[55:40];
    missing = r_expected_valid ? number - r_expected : '0;
    t       = {packet.header[5:0], packet.last[47:0]};
    bound   = r_bound();
    if (kind == 4'd1) begin
      if (r_split) begin
        r_lost = {1'b0, missing} + 1'b1;
      end else begin
        r_lost = {1'b0, missing};
        if (missing != '0) begin
          r_open_gap(bound, t);
        end
        r_single_time = t;
        if (peer_block(packet.header[39:34], receive_cfg.position)) begin
          kgl_ring_single_t single;
          single.time_stamp = t;
          single.block = packet.header[39:34];
          single.crystal = packet.header[33:26];
          single.flags = packet.header[25:22];
          single.energy = packet.header[21:6];
          if (r_progress_valid && !time_before(r_progress, t)) begin
            fail("single arrived at or below the remote progress");
          end
          expected_head.push_back(single);
        end else begin
          r_error = 1'b1;
          stat_foreign++;
        end
      end
      r_expected = number + 1'b1;
    end else begin
      logic pass;
      r_peer_idle_bit = packet.header[23];
      r_silence = 0;
      if (packet.header[21]) begin
        r_lost = '0;
        r_open_gap(bound, {now_1 - kgl_count_t'(253), FRACTION_W'(6'h3F)});
        stat_start_gaps++;
      end else begin
        r_lost = {1'b0, missing};
        if (missing != '0) begin
          r_open_gap(bound, {now_1 - kgl_count_t'(253), FRACTION_W'(6'h3F)});
        end
      end
      r_expected = number;
      pass = !time_before({now_2 - kgl_count_t'(253), FRACTION_W'(6'h3F)}, t) &&
          packet.header[39:24] == receive_cfg.digest && packet.header[22] != receive_cfg.position;
      r_split = !pass;
      if (pass) begin
        r_progress_valid = 1'b1;
        r_progress       = t;
        r_progress_next  = t + 1'b1;
      end
    end
    r_expected_valid = 1'b1;
  endtask

  always @(posedge clk) begin
    // Outputs of this cycle against the reference after the last one
    if (receive_rst_n && !r_in_reset) begin
      if (s_tready != r_ready) begin
        fail($sformatf("s_casc_tready %0d, expected %0d", s_tready, r_ready));
      end
      if (head_valid != (expected_head.size() != 0)) begin
        fail($sformatf("head_valid %0d with %0d expected", head_valid, expected_head.size()));
      end
      if (head_valid && head != expected_head[0]) begin
        fail($sformatf(
             "head time %h block %0d, expected time %h block %0d",
             head.time_stamp,
             head.block,
             expected_head[0].time_stamp,
             expected_head[0].block
             ));
      end
      if (remote_progress_valid != r_progress_valid ||
          (r_progress_valid && remote_progress != r_progress)) begin
        fail($sformatf(
             "Pr %0d %h, expected %0d %h",
             remote_progress_valid,
             remote_progress,
             r_progress_valid,
             r_progress
             ));
      end
      if (stream_bound != r_bound()) begin
        fail($sformatf("S %h, expected %h", stream_bound, r_bound()));
      end
      if (gap_valid != r_gap || (r_gap && (gap_first != r_gap_first || gap_last != r_gap_last)))
          begin
        fail($sformatf(
             "gap %0d [%h, %h], expected %0d [%h, %h]",
             gap_valid,
             gap_first,
             gap_last,
             r_gap,
             r_gap_first,
             r_gap_last
             ));
      end
      if (event_rx_error != r_error) begin
        fail($sformatf("CASC_RX_ERROR event %0d, expected %0d", event_rx_error, r_error));
      end
      if (event_rx_lost != r_lost) begin
        fail($sformatf("CASC_RX_LOST event %0d, expected %0d", event_rx_lost, r_lost));
      end
      if (split != r_split) begin
        fail($sformatf("SPLIT %0d, expected %0d", split, r_split));
      end
      if (peer_idle != (r_peer_idle_bit && r_silence < PEER_IDLE_CYCLES)) begin
        fail($sformatf("PEER_IDLE %0d, expected %0d", peer_idle, !peer_idle));
      end
      if (receive_idle != (expected_head.size() == 0 && r_reserved() == 0)) begin
        fail("receive idle wrong");
      end
      if ($test$plusargs("trace") && split != previous_split) begin
        $display("NUM_BLOCKS=%0d cycle %0d: SPLIT %0d", NUM_BLOCKS, cycle, split);
      end
      if ($test$plusargs("trace") && event_rx_lost > 5000) begin
        $display("NUM_BLOCKS=%0d cycle %0d: %0d lost in one packet", NUM_BLOCKS, cycle,
                 event_rx_lost);
      end
      stat_errors += event_rx_error;
      stat_lost += longint'(event_rx_lost);
      segment_lost += longint'(event_rx_lost);
      stat_ready_low += !s_tready && receive_cfg.enable;
      stat_split_rises += split && !previous_split;
      stat_peer_idle += peer_idle;
      stat_peer_idle_falls += !peer_idle && previous_peer_idle;
    end
    previous_split = split;
    previous_peer_idle = peer_idle;

    r_error = 1'b0;
    r_lost = '0;
    r_gap = 1'b0;

    if (!receive_rst_n) begin
      r_in_reset = 1'b1;
      pending.delete();
      expected_head.delete();
      gather_beats     = 0;
      gather_single    = 1'b0;
      r_enable         = 1'b0;
      r_clear_pending  = 1'b0;
      r_expected_valid = 1'b0;
      r_expected       = '0;
      r_split          = 1'b0;
      r_progress_valid = 1'b0;
      r_progress       = '0;
      r_progress_next  = '0;
      r_single_time    = '0;
      r_peer_idle_bit  = 1'b0;
      r_silence        = 0;
      r_ready          = 1'b0;
    end else begin
      r_in_reset = 1'b0;

      // Pops
      if (head_pop && head_valid) begin
        kgl_ring_single_t popped;
        logic             found;
        popped = expected_head.pop_front();
        found  = 1'b0;
        for (
            int i = int'(history_match);
            i < history.size() && i < int'(history_match + SEARCH_LIMIT);
            i++
        ) begin
          if (history[i] == popped) begin
            found = 1'b1;
            history_match = i + 1;
            if (i >= int'(epoch_history_start)) begin
              segment_popped++;
            end
            break;
          end
        end
        if (!found) begin
          fail("single at the head that was not released, or out of order");
        end
        stat_popped++;
      end

      // Packets
      r_silence++;
      while (pending.size() != 0 && pending[0].due == cycle) begin
        r_packet(pending.pop_front());
      end

      // Reset-like events, S taken a cycle later from the count of the clear
      if (r_clear_pending) begin
        r_progress_next = r_clear_horizon;
        r_single_time   = r_clear_horizon;
        r_clear_pending = 1'b0;
      end
      if (restart || (receive_cfg.enable && !r_enable)) begin
        r_expected_valid = 1'b0;
        r_progress_valid = 1'b0;
        r_clear_pending  = 1'b1;
        r_clear_horizon  = {now - kgl_count_t'(MERGE_BOUND), FRACTION_W'(0)};
      end
      if (!receive_cfg.enable) begin
        r_split         = 1'b0;
        r_peer_idle_bit = 1'b0;
        expected_head.delete();
      end
      r_enable = receive_cfg.enable;

      // Beats taken in this cycle
      if (s_tvalid && s_tready) begin
        if (gather_beats == 0) begin
          gather_header = s_tdata;
          gather_single = s_tdata[63:60] == 4'd1;
          gather_clean  = !presented.corrupt && presented.index == 0;
          gather_id     = presented.id;
        end else begin
          gather_clean = gather_clean && !presented.corrupt && presented.id == gather_id &&
              presented.index == gather_beats;
        end
        gather_beats++;
        if (s_tlast) begin
          packet_t packet;
          packet.due      = cycle + 2;
          packet.header   = gather_header;
          packet.last     = s_tdata;
          packet.beats    = gather_beats;
          packet.reserved = gather_single;
          packet.clean    = gather_clean && gather_beats == 2;
          pending.push_back(packet);
          gather_beats  = 0;
          gather_single = 1'b0;
        end
      end

      r_ready = !receive_cfg.enable || (expected_head.size() + r_reserved() < DEPTH);
      if (expected_head.size() > DEPTH) begin
        fail("receive FIFO model over its depth");
      end
    end

    now_2 = now_1;
    now_1 = now;
    cycle++;
  end

  // Pops
  always @(posedge clk) begin
    head_pop <= $urandom_range(99) < pop_percent;
  end

  // ------------------------------------------------------------------
  // Phases
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic send_quiet();
    // ENABLE changes between packets, with the merge stopped until the send
    // side has nothing on the link
    merge_running = 1'b0;
    do begin
      @(posedge clk);
    end while (m_tvalid || !send_idle);
    #1;
    merge_running = 1'b1;
  endtask

  task automatic traffic(input int unsigned count);
    if ($test$plusargs("trace")) begin
      $display("NUM_BLOCKS=%0d cycle %0d traffic %0d", NUM_BLOCKS, cycle, count);
    end
    for (int unsigned i = 0; i < count; i += 100) begin
      if ($urandom_range(9) == 0) begin
        local_idle = !local_idle;
      end
      wait_cycles(100);
    end
  endtask

  task automatic expect_split(input logic value, input string what);
    if (split != value) begin
      fail($sformatf("SPLIT %0d after %s", split, what));
    end
  endtask

  task automatic drain(input int unsigned count);
    int unsigned saved_error;
    int unsigned saved_pop;
    saved_error = error_percent;
    saved_pop = pop_percent;
    merge_running = 1'b0;
    error_percent = 0;
    pop_percent = 100;
    wait_cycles(count);
    merge_running = 1'b1;
    error_percent = saved_error;
    pop_percent   = saved_pop;
  endtask

  initial begin
    logic        position;
    int unsigned seed;
    done = 1'b0;
    #1 send_rst_n = 1'b0;
    receive_rst_n = 1'b0;
    // Both positions on both sizes across the default seeds
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    position = 1'(seed % 2) ^ (NUM_BLOCKS == 32);
    link_latency = longint'($urandom_range(40, 2));
    send_cfg.enable = 1'b1;
    send_cfg.position = position;
    send_cfg.slack = CASC_SLACK_W'($urandom_range(255, 48));
    send_cfg.digest = CASC_DIGEST_W'($urandom());
    receive_cfg = send_cfg;
    receive_cfg.position = !position;
    next_time = {START_COUNT - kgl_count_t'(START_BEHIND), FRACTION_W'(0)};
    wait_cycles(3);
    send_rst_n = 1'b1;
    receive_rst_n = 1'b1;

    // Clean traffic, then link errors
    traffic(3000);
    error_percent = 8;
    traffic(6000);

    // Receiver stops taking singles: tready falls and the send FIFO drops
    release_percent = 70;
    step_max = 16;
    pop_percent = 0;
    wait_cycles(1500);
    pop_percent = 100;
    wait_cycles(600);
    release_percent = 30;
    step_max = 96;
    pop_percent = 80;
    if (stat_drops == 0) begin
      fail("no send FIFO drop under receive backpressure");
    end

    // Singles of foreign blocks
    foreign_percent = 5;
    traffic(1500);
    foreign_percent = 0;

    // Split: digest, position and a sender ahead in time
    send_cfg.digest = send_cfg.digest ^ 16'h0100;
    traffic(800);
    expect_split(1'b1, "digest mismatch");
    send_cfg.digest = receive_cfg.digest;
    traffic(800);
    expect_split(1'b0, "digest restored");
    send_quiet();
    send_cfg.position = receive_cfg.position;
    traffic(800);
    expect_split(1'b1, "same position");
    send_quiet();
    send_cfg.position = !receive_cfg.position;
    traffic(800);
    expect_split(1'b0, "position restored");
    now_send = now_send + kgl_count_t'(40);
    traffic(800);
    expect_split(1'b1, "sender 40 samples ahead");
    send_pause = 40;
    traffic(1200);
    expect_split(1'b0, "time bases aligned again");

    // Restarts
    for (int i = 0; i < 3; i++) begin
      wait_cycles($urandom_range(400, 50));
      restart = 1'b1;
      wait_cycles(1);
      restart = 1'b0;
    end
    traffic(1000);

    // Sender reset in mid-traffic, then receiver reset
    send_rst_n = 1'b0;
    wait_cycles($urandom_range(6, 1));
    send_rst_n = 1'b1;
    traffic(1500);
    receive_rst_n = 1'b0;
    wait_cycles($urandom_range(6, 1));
    receive_rst_n = 1'b1;
    traffic(1500);

    // ENABLE clear on either side
    send_quiet();
    send_cfg.enable = 1'b0;
    traffic(400);
    send_cfg.enable = 1'b1;
    traffic(1500);
    receive_cfg.enable = 1'b0;
    traffic(400);
    receive_cfg.enable = 1'b1;
    traffic(1500);

    // Final segment from a fresh sender ENABLE, with errors and backpressure,
    // balanced exactly after draining
    send_quiet();
    send_cfg.enable = 1'b0;
    wait_cycles(400);
    segment_lost = 0;
    segment_popped = 0;
    // A corrupted first progress packet would hide the START from the receiver,
    // so the link is kept clean while it goes out
    error_percent = 0;
    send_cfg.enable = 1'b1;
    wait_cycles(200);
    error_percent = 8;
    traffic(3000);
    pop_percent = 0;
    release_percent = 60;
    wait_cycles(800);
    pop_percent = 80;
    release_percent = 30;
    traffic(2000);
    drain(1000);
    if (!send_idle || !receive_idle || expected_head.size() != 0) begin
      fail("not drained");
    end
    if (epoch_released != segment_popped + segment_lost) begin
      fail($sformatf(
           "balance: %0d sent, %0d taken, %0d lost", epoch_released, segment_popped, segment_lost));
    end
    if (epoch_drops != epoch_skipped) begin
      fail($sformatf("%0d drops counted, %0d numbers skipped", epoch_drops, epoch_skipped));
    end
    if (!remote_progress_valid || remote_progress != progress) begin
      fail("remote progress not at the merge progress after draining");
    end

    // Every case must have happened
    if (stat_errors == 0 || stat_corrupted == 0 || stat_lost == 0 || stat_gaps == 0 ||
        stat_start_gaps < 2 || stat_split_rises < 3 || stat_ready_low == 0 ||
        stat_peer_idle == 0 || stat_peer_idle_falls == 0 || stat_foreign == 0) begin
      fail($sformatf(
           "a case did not occur: %0d errors, %0d corrupted, %0d lost, %0d gaps, %0d restart gaps, %0d split rises, %0d tready-low cycles, %0d PEER_IDLE cycles and %0d falls, %0d foreign",
           stat_errors,
           stat_corrupted,
           stat_lost,
           stat_gaps,
           stat_start_gaps,
           stat_split_rises,
           stat_ready_low,
           stat_peer_idle,
           stat_peer_idle_falls,
           stat_foreign
           ));
    end
    $display(
        "tb_kgl_cascade_link: NUM_BLOCKS=%0d position %0d latency %0d: %0d released, %0d sent, %0d dropped, %0d taken, %0d lost, %0d errors (%0d packets corrupted), %0d gaps (%0d restart), %0d split rises, %0d progress packets, %0d tready-low cycles",
        NUM_BLOCKS, send_cfg.position, link_latency, stat_released, stat_sent, stat_drops,
        stat_popped, stat_lost, stat_errors, stat_corrupted, stat_gaps, stat_start_gaps,
        stat_split_rises, stat_progress, stat_ready_low);
    done = 1'b1;
  end

endmodule
