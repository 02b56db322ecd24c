// Link stalls of over 4,096 cycles that fill the delayed queue, with singles list and snapshots on
task automatic kgl_top_long_stall_body();
  localparam int SETTLE_CYCLES = 4000;
  localparam int WINDOW = 32;
  localparam int DELAY = 1024;
  localparam int HIGH_WATER = 16;
  localparam int FRAME_INSTANTS = 3000;
  localparam int QUEUE_RECORDS = 64;
  localparam longint unsigned LONG_STALL_CYCLES = 4096;
  localparam int FILL_INSTANTS = 2000;
  localparam int POLL_CYCLES = 256;
  localparam int POLL_LIMIT = 400;
  localparam int HOLD_CYCLES = 1000;
  localparam int AFTER_INSTANTS = 6000;
  localparam int STALLS = 2;
  localparam longint unsigned STALL_FOREVER = 64'd1 << 40;
  localparam longint unsigned CYCLE_LIMIT = 3_000_000;

  int seed;
  int delayed_address;
  int queued;
  int previous;
  int model_queued;
  int rtl_error;
  int model_error;
  int held;
  int polls;
  int lower_drops;
  longint unsigned stall_start;
  bit in_packet;
  bit delayed_in_flight;

  seed = test_seed();
  u_bench.setup(seed, CYCLE_LIMIT);
  u_bench.reset_chip(4);
  u_bench.wait_release();

  // Pairs one delay apart give mostly delayed records, and every block sends
  // singles-list entries and snapshots that compete for the link
  void'(kgl_seq_set("window", WINDOW));
  void'(kgl_seq_set("delay", DELAY));
  void'(kgl_seq_set("high_water", HIGH_WATER));
  void'(kgl_seq_set("frame_period", FRAME_INSTANTS));
  void'(kgl_seq_set("snapshot", 1));
  void'(kgl_seq_set("run_snapshot", 1));
  u_bench.run_sequence("coinc");
  u_bench.run_sequence("blocks");
  u_bench.wait_cycles(SETTLE_CYCLES);
  delayed_address = kgl_seq_global_address("delayed");

  // Packet in flight on the port
  in_packet = 1'b0;
  delayed_in_flight = 1'b0;
  fork
    forever begin
      @(posedge u_bench.clk);
      if (u_bench.rst_n && u_bench.m_axis_tvalid && u_bench.m_axis_tready) begin
        if (!in_packet) begin
          delayed_in_flight = kgl_seq_packet_type(longint'(u_bench.m_axis_tdata)) == PACKET_DELAYED;
        end
        in_packet = !u_bench.m_axis_tlast;
      end
    end
  join_none

  u_bench.link.set_profile(LINK_10G);
  u_bench.run_sequence("run");
  u_bench.start_traffic("b2b_pairs", $sformatf(
                        "rate=50e3;pair_rate=4e6;pair_time=%0d.0:%0d.0", DELAY, DELAY), seed);
  for (int stall = 0; stall < STALLS; stall++) begin
    u_bench.run_instants(FILL_INSTANTS);

    // DELAYED counts the records queued, so the records held are those not
    // yet delivered, less one whose packet is on the port. The delayed queue
    // is full once DELAYED stops while the model has decided further records.
    u_bench.link.stall_period = STALL_FOREVER;
    u_bench.link.stall_length = STALL_FOREVER - 1;
    u_bench.link.set_profile(LINK_STALL);
    stall_start = u_bench.cycle;
    polls = 0;
    queued = -1;
    do begin
      previous = queued;
      u_bench.wait_cycles(POLL_CYCLES);
      u_bench.apb_access(ACCESS_READ, delayed_address, 0, 0, rtl_error, queued, model_error,
                         model_queued);
      held = queued - u_bench.packets[PACKET_DELAYED] - int'(in_packet && delayed_in_flight);
      polls++;
    end while ((queued != previous || model_queued < queued + 2 ||
                u_bench.cycle - stall_start < LONG_STALL_CYCLES) && polls < POLL_LIMIT);
    if (polls == POLL_LIMIT || held < QUEUE_RECORDS) begin
      u_bench.error($sformatf("stall %0d: delayed queue not full, %0d records held", stall, held));
    end
    u_bench.wait_cycles(HOLD_CYCLES);
    $display("stall %0d: tready low for %0d cycles, %0d delayed records held", stall,
             u_bench.cycle - stall_start, held);
    u_bench.link.set_profile(LINK_10G);
    u_bench.run_instants(AFTER_INSTANTS);
  end

  u_bench.stop_traffic();
  u_bench.drain_and_check();
  u_bench.reconcile_singles(u_bench.all_blocks());
  u_bench.check_identity(1'b0);

  // The lower classes lost entries to the link, and no single was lost to buffer space
  lower_drops = 0;
  for (int b = 0; b < NUM_BLOCKS; b++) begin
    lower_drops += u_bench.counter_of(
        b, "singles_list_drop"
    ) + u_bench.counter_of(
        b, "snapshot_drop"
    );
    if (u_bench.counter_of(b, "buffer_full_drop") != 0) begin
      u_bench.error(
          $sformatf(
          "block %0d lost %0d singles to buffer space", b, u_bench.counter_of(b, "buffer_full_drop")
          ));
    end
  end
  if (lower_drops == 0) begin
    u_bench.error("no singles-list entry or snapshot was dropped");
  end
  $display("%0d prompt and %0d delayed records, %0d singles-list entries and snapshots dropped",
           u_bench.packets[PACKET_PROMPT], u_bench.packets[PACKET_DELAYED], lower_drops);
  u_bench.finish("tb_kgl_top_long_stall");
endtask
