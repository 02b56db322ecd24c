// Shared steps of the cascade fault tests
`ifndef KGL_RING_FAULT_COMMON_SVH
`define KGL_RING_FAULT_COMMON_SVH

import "DPI-C" function int kgl_dpi_ring_leave(input int id);

localparam int POLICY_ALL_PAIRS = 0;
localparam int POLICY_KILL_ALL = 1;
localparam int POLICY_HIGHEST = 2;
localparam int CYCLES_PER_SAMPLE = 4;
localparam int QUIET_LINK_HOLD = 300;
localparam int PROMPTS = 'h100;
localparam int DELAYED = 'h104;

// Raw counters of both chips, CASC_STATUS last
typedef enum int {
  FAULT_TX,
  FAULT_TX_DROP,
  FAULT_RX,
  FAULT_RX_LATE,
  FAULT_RX_LOST,
  FAULT_RX_ERROR,
  FAULT_PAIR_LOST,
  FAULT_STATUS,
  FAULT_FIELDS
} fault_field_e;

typedef int fault_counts_t[CHIPS][FAULT_FIELDS];

int fault_address[FAULT_STATUS] = '{
    CASC_TX_SINGLES,
    CASC_TX_DROP,
    CASC_RX_SINGLES,
    CASC_RX_LATE,
    CASC_RX_LOST,
    CASC_RX_ERROR,
    CASC_PAIR_LOST
};

task automatic fault_read(output fault_counts_t counts);
  for (int chip = 0; chip < CHIPS; chip++) begin
    for (int i = 0; i < int'(FAULT_STATUS); i++) begin
      read_raw(chip, fault_address[i], counts[chip][i]);
    end
    read_raw(chip, CASC_STATUS, counts[chip][FAULT_STATUS]);
  end
endtask

function automatic string fault_text(input fault_counts_t counts, input int chip);
  return $sformatf(
      "chip %0d: TX %0d, TX_DROP %0d, RX %0d, RX_LATE %0d, RX_LOST %0d, RX_ERROR %0d, PAIR_LOST %0d, STATUS %0h",
      chip, counts[chip][FAULT_TX], counts[chip][FAULT_TX_DROP], counts[chip][FAULT_RX],
      counts[chip][FAULT_RX_LATE], counts[chip][FAULT_RX_LOST], counts[chip][FAULT_RX_ERROR],
      counts[chip][FAULT_PAIR_LOST], counts[chip][FAULT_STATUS]);
endfunction

// Receive-side view of the link into a chip
function automatic void fault_start_receiver(input int chip, input int sender_position);
  if (chip == 0) u_back.u_receive_chk.start(sender_position, NUM_BLOCKS);
  else u_forward.u_receive_chk.start(sender_position, NUM_BLOCKS);
endfunction

function automatic longint fault_received(input int chip, input string what);
  longint unsigned value;
  if (chip == 0) begin
    case (what)
      "bad": value = u_back.u_receive_chk.bad_packets;
      "foreign": value = u_back.u_receive_chk.foreign_singles;
      "good": value = u_back.u_receive_chk.good_singles;
      "lost": value = u_back.u_receive_chk.lost;
      default: value = u_back.u_receive_chk.packets;
    endcase
  end else begin
    case (what)
      "bad": value = u_forward.u_receive_chk.bad_packets;
      "foreign": value = u_forward.u_receive_chk.foreign_singles;
      "good": value = u_forward.u_receive_chk.good_singles;
      "lost": value = u_forward.u_receive_chk.lost;
      default: value = u_forward.u_receive_chk.packets;
    endcase
  end
  return longint'(value);
endfunction

function automatic longint fault_sent(input int chip, input bit skipped);
  if (chip == 0) return longint'(skipped ? u_monitor0.numbers_skipped : u_monitor0.singles);
  return longint'(skipped ? u_monitor1.numbers_skipped : u_monitor1.singles);
endfunction

// Ring pairs only within each chip, so that under all pairs a chip's records
// follow from its own singles
task automatic fault_mask_cross_pairs(input int chip);
  for (int i = 0; i < 2 * NUM_BLOCKS; i++) begin
    for (int word = 0; word < (NUM_BLOCKS > 16 ? 2 : 1); word++) begin
      int value;
      value = 0;
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        int j;
        j = 32 * word + bit_index;
        value[bit_index] = j < 2 * NUM_BLOCKS && j / NUM_BLOCKS == i / NUM_BLOCKS;
      end
      write_chip(chip, CASC_PAIR_MAP + 8 * i + 4 * word, value, 0);
    end
  end
endtask

// Both chips set up and synced, at positions 0 and 1
task automatic fault_setup(input int seed, input longint unsigned limit, input int policy,
                           input bit mask_cross, input int slack);
  setup_ring(seed, limit);
  void'(kgl_seq_set("policy", policy));
  sequence_both("coinc");
  sequence_both("blocks");
  for (int chip = 0; chip < CHIPS; chip++) begin
    if (slack != 64) write_chip(chip, CASC_SLACK, slack, 0);
    if (mask_cross) fault_mask_cross_pairs(chip);
  end
  enable_cascade(0, 1'b1, 0);
  enable_cascade(1, 1'b1, 1);
  fault_start_receiver(0, 1);
  fault_start_receiver(1, 0);
  u_chip0.wait_cycles(4000);
  sync_both();
endtask

// Each model alone, on the chip's own view of the ring
function automatic void fault_own_view();
  void'(kgl_dpi_ring_leave(u_chip0.model));
  void'(kgl_dpi_ring_leave(u_chip1.model));
endfunction

// The output stream of a chip held low for a number of cycles
task automatic fault_stall_output(input int chip, input int cycles);
  kgl_top_tb_pkg::kgl_link link;
  kgl_top_tb_pkg::link_profile_e profile;
  link = chip == 0 ? u_chip0.link : u_chip1.link;
  profile = link.profile;
  link.stall_period = 64'h4000_0000_0000_0000;
  link.stall_length = link.cycle + longint'(cycles);
  link.set_profile(kgl_top_tb_pkg::LINK_STALL);
  u_chip0.wait_cycles(cycles);
  link.set_profile(profile);
endtask

// Cascade output of a chip held for a number of cycles, starting on a sample
task automatic fault_stall_cascade(input int chip, input int cycles);
  while (u_chip0.quiet_cycles % longint'(CYCLES_PER_SAMPLE) != 0) @(posedge clk);
  if (chip == 0) u_forward.hold_input = 1'b1;
  else u_back.hold_input = 1'b1;
  u_chip0.wait_cycles(cycles);
  if (chip == 0) u_forward.hold_input = 1'b0;
  else u_back.hold_input = 1'b0;
endtask

// Every link empty and held, so an ENABLE change has nothing in flight
task automatic fault_hold_links(input bit hold);
  u_forward.hold_input = hold;
  u_back.hold_input = hold;
  if (hold) u_chip0.wait_cycles(QUIET_LINK_HOLD);
endtask

task automatic fault_drain();
  sequence_both("stop");
  wait_idle_both();
  u_chip0.wait_cycles(LINK_DRAIN_CYCLES);
  wait_idle_both();
  fork
    u_chip0.wait_stream_quiet();
    u_chip1.wait_stream_quiet();
  join
endtask

task automatic fault_close_models();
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
endtask

function automatic int fault_delta(input fault_counts_t start_counts, input fault_counts_t end_counts,
                                   input int chip, input fault_field_e field);
  return end_counts[chip][field] - start_counts[chip][field];
endfunction

// Balance of each direction over a span in which neither chip was reset or re-enabled
function automatic void fault_check_balance(input fault_counts_t start_counts,
                                            input fault_counts_t end_counts, input string when);
  for (int sender = 0; sender < CHIPS; sender++) begin
    int receiver;
    int sent;
    int taken;
    receiver = 1 - sender;
    sent = fault_delta(start_counts, end_counts, sender, FAULT_TX);
    taken = fault_delta(start_counts, end_counts, receiver, FAULT_RX) +
        fault_delta(start_counts, end_counts, receiver, FAULT_RX_LATE) +
        fault_delta(start_counts, end_counts, receiver, FAULT_RX_LOST);
    if (sent != taken) begin
      error($sformatf("%s: chip %0d sent %0d singles, chip %0d received, late or lost %0d", when,
                      sender, sent, receiver, taken));
    end
  end
endfunction

// Counts since both chips were enabled against the link as the receiver saw it
function automatic void fault_check_link(input fault_counts_t counts, input string when,
                                         input bit with_blocks = 1'b1);
  for (int sender = 0; sender < CHIPS; sender++) begin
    int receiver;
    receiver = 1 - sender;
    if (longint'(counts[receiver][FAULT_RX_ERROR]) !=
        fault_received(receiver, "bad") + fault_received(receiver, "foreign")) begin
      error($sformatf("%s: chip %0d CASC_RX_ERROR %0d, %0d damaged packets and %0d foreign singles delivered",
                      when, receiver, counts[receiver][FAULT_RX_ERROR], fault_received(
                      receiver, "bad"), fault_received(receiver, "foreign")));
    end
    if (longint'(counts[receiver][FAULT_RX_LOST]) != fault_received(receiver, "lost")) begin
      error($sformatf("%s: chip %0d CASC_RX_LOST %0d, %0d numbers missing in its good packets",
                      when, receiver, counts[receiver][FAULT_RX_LOST], fault_received(
                      receiver, "lost")));
    end
    if (longint'(counts[receiver][FAULT_RX]) + longint'(counts[receiver][FAULT_RX_LATE]) !=
        fault_received(receiver, "good")) begin
      error($sformatf("%s: chip %0d CASC_RX_SINGLES %0d plus CASC_RX_LATE %0d, %0d good singles delivered",
                      when, receiver, counts[receiver][FAULT_RX], counts[receiver][FAULT_RX_LATE],
                      fault_received(receiver, "good")));
    end
    if (longint'(counts[sender][FAULT_TX_DROP]) != fault_sent(sender, 1'b1)) begin
      error($sformatf("%s: chip %0d CASC_TX_DROP %0d, %0d numbers skipped on its link", when,
                      sender, counts[sender][FAULT_TX_DROP], fault_sent(sender, 1'b1)));
    end
    if (longint'(counts[sender][FAULT_TX]) != fault_sent(sender, 1'b0) + fault_sent(sender, 1'b1))
    begin
      error($sformatf("%s: chip %0d CASC_TX_SINGLES %0d, %0d singles sent and %0d skipped", when,
                      sender, counts[sender][FAULT_TX], fault_sent(sender, 1'b0), fault_sent(
                      sender, 1'b1)));
    end
    if (with_blocks && counts[sender][FAULT_TX] != accepted_sum(sender)) begin
      error($sformatf("%s: chip %0d CASC_TX_SINGLES %0d, its blocks accepted %0d", when, sender,
                      counts[sender][FAULT_TX], accepted_sum(sender)));
    end
  end
endfunction

function automatic void fault_expect_status(input fault_counts_t counts, input int chip,
                                            input int status_bit, input bit value,
                                            input string when);
  if (counts[chip][FAULT_STATUS][status_bit] != value) begin
    error($sformatf("%s: chip %0d CASC_STATUS %08h, bit %0d expected %0b", when, chip,
                    counts[chip][FAULT_STATUS], status_bit, value));
  end
endfunction

// Coincidence records of both outputs, so that no single shows up in two
// pairs. A single is named by its block, its time and the stream it was in
// (prompt, delayed copy, delayed original). B of a delayed record is named by
// t(A) plus the difference, which is the same for every record it is in.
int fault_single_use[string];
bit fault_unique = 1'b0;
int fault_reuse = 0;
int fault_records[CHIPS] = '{0, 0};
int fault_beat[CHIPS] = '{0, 0};
longint fault_record[CHIPS][3];

function automatic void fault_clear_records();
  fault_single_use.delete();
  fault_reuse = 0;
  fault_records = '{0, 0};
endfunction

function automatic void fault_use(input string key, input int chip);
  if (fault_unique && fault_single_use.exists(key)) begin
    fault_reuse++;
    if (fault_reuse <= 10) begin
      error($sformatf("chip %0d: single %s in a second reported pair", chip, key));
    end
  end
  fault_single_use[key] = chip;
endfunction

function automatic void fault_take_record(input int chip);
  longint header;
  longint time_a;
  longint time_b;
  bit delayed;
  int difference;
  header = fault_record[chip][0];
  delayed = kgl_seq_packet_type(header) == PACKET_DELAYED;
  difference = int'(signed'(header[39:24]));
  time_a = fault_record[chip][1] & ((longint'(1) << 54) - 1);
  time_b = (time_a + longint'(difference)) & ((longint'(1) << 54) - 1);
  fault_records[chip]++;
  fault_use($sformatf("%0d/%0d/%0h", delayed ? 1 : 0, header[51:46], time_a), chip);
  fault_use($sformatf("%0d/%0d/%0h", delayed ? 2 : 0, header[45:40], time_b), chip);
endfunction

function automatic void fault_record_beat(input int chip, input longint data, input bit last);
  int kind;
  if (fault_beat[chip] == 0) begin
    fault_record[chip][0] = data;
  end else if (fault_beat[chip] < 3) begin
    fault_record[chip][fault_beat[chip]] = data;
  end
  fault_beat[chip]++;
  if (last) begin
    kind = kgl_seq_packet_type(fault_record[chip][0]);
    if ((kind == PACKET_PROMPT || kind == PACKET_DELAYED) && fault_beat[chip] == 3) begin
      fault_take_record(chip);
    end
    fault_beat[chip] = 0;
  end
endfunction

always @(posedge clk) begin
  if (!u_chip0.rst_n) fault_beat[0] = 0;
  else if (u_chip0.m_axis_tvalid && u_chip0.m_axis_tready)
    fault_record_beat(0, u_chip0.m_axis_tdata, u_chip0.m_axis_tlast);
  if (!u_chip1.rst_n) fault_beat[1] = 0;
  else if (u_chip1.m_axis_tvalid && u_chip1.m_axis_tready)
    fault_record_beat(1, u_chip1.m_axis_tdata, u_chip1.m_axis_tlast);
end

// The ring stream order checkers of both chips
function automatic void fault_check_order(input string when);
  int violations;
  violations = u_chip0.u_dut.u_ring_order_chk.errors + u_chip1.u_dut.u_ring_order_chk.errors;
  if (violations != 0) begin
    error($sformatf("%s: %0d ring stream order violations", when, violations));
  end
  if (u_chip0.u_dut.u_ring_order_chk.singles == 0 || u_chip1.u_dut.u_ring_order_chk.singles == 0)
  begin
    error($sformatf("%s: the order checker saw no single", when));
  end
  $display("%s: order checked on %0d and %0d ring singles, ring progress stepped back %0d and %0d times",
           when, u_chip0.u_dut.u_ring_order_chk.singles, u_chip1.u_dut.u_ring_order_chk.singles,
           u_chip0.u_dut.u_ring_order_chk.progress_steps_back,
           u_chip1.u_dut.u_ring_order_chk.progress_steps_back);
endfunction

`endif
