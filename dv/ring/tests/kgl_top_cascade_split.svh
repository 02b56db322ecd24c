// Split rings: other settings, equal positions, a sync taken by one chip and a peer reset
`include "kgl_ring_fault_common.svh"

if (1) begin : kgl_top_cascade_split
  localparam int RUN_INSTANTS = 1200;
  localparam int SETTLE_CYCLES = 3000;
  localparam int OTHER_WINDOW = 192;
  localparam int WINDOW = 128;
  localparam longint unsigned CYCLE_LIMIT = 2_500_000;

  int seed;
  string options = "rate=150e3;pair_rate=2e6;pair_time=-1:1";
  int phase = 0;

  task automatic run_phase();
    phase++;
    sequence_both("run");
    start_both("b2b_pairs", options, options, 16 * seed + phase);
    u_chip0.run_instants(RUN_INSTANTS);
    stop_both();
    fault_drain();
  endtask

  function automatic void expect_split(input fault_counts_t counts, input bit split0,
                                       input bit split1, input string when);
    fault_expect_status(counts, 0, STATUS_SPLIT, split0, when);
    fault_expect_status(counts, 1, STATUS_SPLIT, split1, when);
  endfunction

  // Nothing lost, late or damaged in either direction
  function automatic void check_clean(input fault_counts_t start_counts, input fault_counts_t end_counts,
                                      input string when);
    fault_check_balance(start_counts, end_counts, when);
    for (int chip = 0; chip < CHIPS; chip++) begin
      for (int field = FAULT_TX_DROP; field <= FAULT_PAIR_LOST; field++) begin
        if (field != FAULT_RX && fault_delta(start_counts, end_counts, chip, fault_field_e'(field)) != 0)
        begin
          error($sformatf("%s: chip %0d counter %04h grew by %0d", when, chip,
                          fault_address[field], fault_delta(start_counts, end_counts, chip, fault_field_e'(
                          field))));
        end
      end
    end
  endfunction

  // Every good single from the peer dropped: as lost while SPLIT is set, or
  // as late when the peer's time base is behind by more than the slack
  function automatic void check_dropped(input fault_counts_t start_counts, input fault_counts_t end_counts,
                                        input int receiver, input fault_field_e field,
                                        input bit foreign_allowed, input string when);
    int sender;
    int sent;
    int dropped;
    int foreign;
    sender = 1 - receiver;
    sent = fault_delta(start_counts, end_counts, sender, FAULT_TX);
    dropped = fault_delta(start_counts, end_counts, receiver, field);
    foreign = foreign_allowed ? fault_delta(start_counts, end_counts, receiver, FAULT_RX_ERROR) : 0;
    if (sent == 0) begin
      error($sformatf("%s: chip %0d sent no single", when, sender));
    end
    if (dropped + foreign != sent || fault_delta(start_counts, end_counts, receiver, FAULT_RX) != 0) begin
      error($sformatf("%s: chip %0d sent %0d singles, chip %0d took %0d, counted %0d in %04h and %0d in CASC_RX_ERROR",
                      when, sender, sent, receiver, fault_delta(start_counts, end_counts, receiver, FAULT_RX),
                      dropped, fault_address[field], foreign));
    end
    if (foreign != 0) begin
      $display("%s: chip %0d counted %0d of the peer's singles in CASC_RX_ERROR and %0d in %04h",
               when, receiver, foreign, dropped, fault_address[field]);
    end
    fault_check_balance(start_counts, end_counts, when);
  endfunction

  task automatic poll_peer_idle(input int chip);
    int status;
    int polls;
    polls = 0;
    do begin
      u_chip0.wait_cycles(64);
      read_raw(chip, CASC_STATUS, status);
      polls++;
    end while (!status[STATUS_PEER_IDLE] && polls < PEER_IDLE_POLLS);
    if (!status[STATUS_PEER_IDLE]) begin
      error($sformatf("chip %0d: CASC_STATUS %08h without PEER_IDLE", chip, status));
    end
  endtask

  function automatic void restart_order(input int chip);
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (chip == 0) u_chip0.has_single[b] = 1'b0;
      else u_chip1.has_single[b] = 1'b0;
    end
    if (chip == 0) u_monitor0.restart();
    else u_monitor1.restart();
  endfunction

  // A sync on both chips that does not wait for SPLIT to clear, with the
  // models joined so that both take it
  task automatic sync_peers();
    void'(kgl_dpi_ring_join(u_chip0.model, u_chip1.model));
    poll_peer_idle(0);
    poll_peer_idle(1);
    fork
      u_chip0.pulse_sync();
      u_chip1.pulse_sync();
    join
    restart_order(0);
    restart_order(1);
    if (kgl_dpi_count(u_chip0.model) != kgl_dpi_count(u_chip1.model)) begin
      error("the models count apart after the sync");
    end
  endtask

  // Chip 1 leaves and joins again at another position, with nothing in flight
  task automatic reposition(input int position);
    fault_hold_links(1'b1);
    enable_cascade(1, 1'b0, 0);
    fault_hold_links(1'b0);
    u_chip0.wait_cycles(1000);
    fault_hold_links(1'b1);
    enable_cascade(1, 1'b1, position);
    fault_hold_links(1'b0);
    u_chip0.wait_cycles(SETTLE_CYCLES);
  endtask

  task automatic run();
    fault_counts_t start_counts;
    fault_counts_t end_counts;
    fault_counts_t rejoined;
    longint bad_before;
    longint delivered;
    int syncs_ignored;

    seed = test_seed();
    fault_setup(seed, CYCLE_LIMIT, POLICY_ALL_PAIRS, 1'b1, 64);
    set_links(100, 0, 0, 1);

    // Healthy ring first
    fault_read(start_counts);
    run_phase();
    fault_read(end_counts);
    expect_split(end_counts, 1'b0, 1'b0, "healthy");
    check_clean(start_counts, end_counts, "healthy");

    // Another window on chip 1, so the digests differ
    void'(kgl_seq_set("window", OTHER_WINDOW));
    u_chip1.run_sequence("coinc");
    u_chip0.wait_cycles(SETTLE_CYCLES);
    fault_read(start_counts);
    expect_split(start_counts, 1'b1, 1'b1, "settings differ");
    run_phase();
    fault_read(end_counts);
    expect_split(end_counts, 1'b1, 1'b1, "settings differ, after the run");
    check_dropped(start_counts, end_counts, 0, FAULT_RX_LOST, 1'b0, "settings differ");
    check_dropped(start_counts, end_counts, 1, FAULT_RX_LOST, 1'b0, "settings differ");
    void'(kgl_seq_set("window", WINDOW));
    u_chip1.run_sequence("coinc");
    u_chip0.wait_cycles(SETTLE_CYCLES);
    fault_read(end_counts);
    expect_split(end_counts, 1'b0, 1'b0, "settings agree again");

    // Both chips at position 0
    reposition(0);
    fault_read(start_counts);
    expect_split(start_counts, 1'b1, 1'b1, "equal positions");
    run_phase();
    fault_read(end_counts);
    expect_split(end_counts, 1'b1, 1'b1, "equal positions, after the run");
    check_dropped(start_counts, end_counts, 0, FAULT_RX_LOST, 1'b1, "equal positions");
    check_dropped(start_counts, end_counts, 1, FAULT_RX_LOST, 1'b1, "equal positions");
    reposition(1);
    fault_read(end_counts);
    expect_split(end_counts, 1'b0, 1'b0, "positions restored");

    // A sync taken by chip 0 alone puts it behind chip 1 by the time since the
    // last sync. Chip 0 sees chip 1 ahead and sets SPLIT, chip 1 sees chip 0
    // as stalled and drops its singles as late.
    read_raw(0, kgl_seq_global_address("syncs_ignored"), syncs_ignored);
    poll_peer_idle(0);
    u_chip0.pulse_sync();
    restart_order(0);
    read_raw(0, kgl_seq_global_address("syncs_ignored"), end_counts[0][0]);
    if (end_counts[0][0] != syncs_ignored) begin
      error("chip 0 ignored the sync");
    end
    fault_own_view();
    u_chip0.wait_cycles(SETTLE_CYCLES);
    fault_read(start_counts);
    expect_split(start_counts, 1'b1, 1'b0, "sync on chip 0 only");
    fault_expect_status(start_counts, 1, STATUS_TIMEOUT, 1'b1, "sync on chip 0 only");
    run_phase();
    fault_read(end_counts);
    expect_split(end_counts, 1'b1, 1'b0, "sync on chip 0 only, after the run");
    check_dropped(start_counts, end_counts, 0, FAULT_RX_LOST, 1'b0, "sync on chip 0 only");
    check_dropped(start_counts, end_counts, 1, FAULT_RX_LATE, 1'b0, "sync on chip 0 only");
    sync_peers();
    u_chip0.wait_cycles(SETTLE_CYCLES);
    fault_read(end_counts);
    expect_split(end_counts, 1'b0, 1'b0, "after a sync on both");

    // Chip 1 reset in mid-run: silence, then a restart at a time base behind chip 0
    fault_own_view();
    fault_read(start_counts);
    bad_before = fault_received(0, "bad");
    sequence_both("run");
    start_both("b2b_pairs", options, options, 16 * seed + 15);
    u_chip0.run_instants(RUN_INSTANTS / 2);
    u_chip1.reset_chip(4);
    u_chip1.wait_release();
    enabled[1] = 1'b0;
    u_monitor1.stop();
    delivered = fault_received(1, "packets");
    u_chip0.run_instants(RUN_INSTANTS / 2);
    fault_read(end_counts);
    fault_expect_status(end_counts, 0, STATUS_TIMEOUT, 1'b1, "peer reset");
    fault_expect_status(end_counts, 0, STATUS_SPLIT, 1'b0, "peer reset");
    stop_both();
    fault_drain();
    u_chip1.run_sequence("coinc");
    u_chip1.run_sequence("blocks");
    fault_mask_cross_pairs(1);
    fault_hold_links(1'b1);
    delivered = fault_received(1, "packets") - delivered;
    read_raw(1, CASC_RX_ERROR, end_counts[1][FAULT_RX_ERROR]);
    if (longint'(end_counts[1][FAULT_RX_ERROR]) < delivered ||
        longint'(end_counts[1][FAULT_RX_ERROR]) > delivered + 1) begin
      error($sformatf("chip 1 after its reset: CASC_RX_ERROR %0d, %0d packets delivered",
                      end_counts[1][FAULT_RX_ERROR], delivered));
    end
    enable_cascade(1, 1'b1, 1);
    fault_hold_links(1'b0);
    u_chip0.wait_cycles(SETTLE_CYCLES);
    fault_read(rejoined);
    expect_split(rejoined, 1'b0, 1'b1, "reset peer back");
    fault_expect_status(rejoined, 0, STATUS_TIMEOUT, 1'b1, "reset peer back");
    if (longint'(fault_delta(start_counts, rejoined, 0, FAULT_RX_ERROR)) !=
        fault_received(0, "bad") - bad_before) begin
      error($sformatf("peer reset: chip 0 CASC_RX_ERROR grew by %0d, %0d damaged packets delivered",
                      fault_delta(start_counts, rejoined, 0, FAULT_RX_ERROR), fault_received(0, "bad") -
                      bad_before));
    end
    sync_peers();
    u_chip0.wait_cycles(SETTLE_CYCLES);

    // Healthy ring again
    fault_read(start_counts);
    expect_split(start_counts, 1'b0, 1'b0, "after the reset and a sync");
    run_phase();
    fault_read(end_counts);
    expect_split(end_counts, 1'b0, 1'b0, "healthy again");
    check_clean(start_counts, end_counts, "healthy again");
    $display("%s", fault_text(end_counts, 0));
    $display("%s", fault_text(end_counts, 1));

    fault_close_models();
    u_chip0.reconcile_singles(u_chip0.all_blocks());
    u_chip1.reconcile_singles(u_chip1.all_blocks());
    // Chip 1 took pulses while it was in reset, which no counter sees
    u_chip0.check_identity(1'b0);
    fault_check_order("split");
    finish_ring("tb_kgl_top_cascade_split");
  endtask
end

task automatic kgl_top_cascade_split_body();
  kgl_top_cascade_split.run();
endtask
