// The cascade disabled on one side and then on both
if (1) begin : kgl_top_cascade_disabled
  localparam int SETTLE_CYCLES = 4000;
  localparam int RUN_INSTANTS = 4000;
  localparam int QUIET_LINK_CYCLES = 300;
  localparam longint unsigned CYCLE_LIMIT = 600_000;

  int seed;
  longint unsigned beats_before[CHIPS];
  longint unsigned delivered_seen[CHIPS] = '{0, 0};
  longint unsigned dropped_expected[CHIPS] = '{0, 0};

  function automatic longint unsigned delivered_to(input int chip);
    return chip == 0 ? u_back.packets_out : u_forward.packets_out;
  endfunction

  // Packets delivered while the chip was disabled, counted when no packet is
  // on its way, that is after the sender stopped or with the links held
  function automatic void note_delivered();
    for (int chip = 0; chip < CHIPS; chip++) begin
      if (!enabled[chip]) begin
        dropped_expected[chip] += delivered_to(chip) - delivered_seen[chip];
      end
      delivered_seen[chip] = delivered_to(chip);
    end
  endfunction

  task automatic check_dropped_packets(input string when);
    int value;
    u_forward.hold_input = 1'b1;
    u_back.hold_input = 1'b1;
    u_chip0.wait_cycles(QUIET_LINK_CYCLES);
    note_delivered();
    for (int chip = 0; chip < CHIPS; chip++) begin
      read_raw(chip, CASC_RX_ERROR, value);
      if (longint'(value) != longint'(dropped_expected[chip])) begin
        error($sformatf("%s: chip %0d CASC_RX_ERROR %0d, %0d packets delivered while disabled",
                        when, chip, value, dropped_expected[chip]));
      end
    end
    u_forward.hold_input = 1'b0;
    u_back.hold_input = 1'b0;
  endtask

  // The chip stops sending, and once its last packet is delivered the other
  // chip may change its own setting
  task automatic set_both(input bit enable0, input bit enable1);
    bit enable[CHIPS];
    enable[0] = enable0;
    enable[1] = enable1;
    for (int chip = 0; chip < CHIPS; chip++) begin
      if (enabled[chip] && !enable[chip]) begin
        enable_cascade(chip, 1'b0, 0);
      end
    end
    u_chip0.wait_cycles(QUIET_LINK_CYCLES);
    note_delivered();
    for (int chip = 0; chip < CHIPS; chip++) begin
      if (!enabled[chip] && enable[chip]) begin
        enable_cascade(chip, 1'b1, chip);
      end
    end
    beats_before[0] = u_forward.beats_in;
    beats_before[1] = u_back.beats_in;
  endtask

  // One side enabled: it times out and sends, the other drops what it gets
  // and sends nothing. All pairs, because a chip that times out withholds
  // every candidate under the other policies.
  task automatic one_side(input int chip, input int traffic_seed);
    int peer;
    int status;
    string when;

    peer = 1 - chip;
    when = $sformatf("chip %0d alone", chip);
    set_both(chip == 0, chip == 1);
    u_chip0.wait_cycles(SETTLE_CYCLES / 4);
    sequence_both("run");
    start_both("b2b_pairs", "pair_time=-1:1", "pair_time=-1:1", traffic_seed);
    u_chip0.run_instants(RUN_INSTANTS / 2);
    read_raw(chip, CASC_STATUS, status);
    if (!status[STATUS_TIMEOUT]) begin
      error($sformatf("%s: CASC_STATUS %08h without TIMEOUT", when, status));
    end
    u_chip0.run_instants(RUN_INSTANTS / 2);
    stop_both();
    drain_both();

    if ((peer == 0 ? u_forward.beats_in : u_back.beats_in) != beats_before[peer]) begin
      error($sformatf("%s: chip %0d sent beats while disabled", when, peer));
    end
    if (casc_counter[chip][CASC_TX_SINGLES] == 0) begin
      error($sformatf("%s: no single sent", when));
    end
    foreach (loss_counters[i]) begin
      if (loss_counters[i] != CASC_RX_ERROR && casc_counter[chip][loss_counters[i]] != 0) begin
        error($sformatf("%s: chip %0d counter %04h is %0d, expected 0", when, chip,
                        loss_counters[i], casc_counter[chip][loss_counters[i]]));
      end
    end
    check_dropped_packets(when);
    $display("%s: %0d singles sent, %0d and %0d packets dropped", when,
             casc_counter[chip][CASC_TX_SINGLES], dropped_expected[0], dropped_expected[1]);
  endtask

  task automatic run();
    seed = test_seed();
    setup_ring(seed, CYCLE_LIMIT);
    set_links(100, 0, 0, 1);
    sequence_both("coinc");
    sequence_both("blocks");
    u_chip0.wait_cycles(SETTLE_CYCLES);

    one_side(0, 3 * seed);
    one_side(1, 3 * seed + 1);

    // Both disabled: two single chips, and nothing on either link
    set_both(1'b0, 1'b0);
    sequence_both("run");
    start_both("b2b_pairs", "pair_time=-1:1", "pair_time=-1:1", 3 * seed + 2);
    u_chip0.run_instants(RUN_INSTANTS);
    stop_both();
    drain_both();
    if (u_forward.beats_in != beats_before[0] || u_back.beats_in != beats_before[1]) begin
      error("beats sent with both chips disabled");
    end
    check_dropped_packets("both disabled");

    u_chip0.reconcile_singles(u_chip0.all_blocks());
    u_chip1.reconcile_singles(u_chip1.all_blocks());
    u_chip0.check_identity(1'b0);
    u_chip1.check_identity(1'b0);
    finish_ring("tb_kgl_top_cascade_disabled");
  endtask
end

task automatic kgl_top_cascade_disabled_body();
  kgl_top_cascade_disabled.run();
endtask
