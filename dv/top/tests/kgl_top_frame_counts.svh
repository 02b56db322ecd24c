// Counters carried by frame marks, against the singles delivered before each boundary and the registers
if (1) begin : kgl_top_frame_counts
  localparam int BLOCKS = NUM_BLOCKS;
  localparam int SETTLE_CYCLES = 4000;
  localparam int FRAME_INSTANTS = 1500;
  localparam int RUN_INSTANTS = 15_000;
  localparam int QUIET_MARKS = 2;
  localparam int TOKEN_BLOCKS = 'h0024;
  localparam int TOKEN = (2 << 16) | 100;
  localparam longint HORIZON = 256;
  localparam longint unsigned CYCLE_LIMIT = 1_500_000;

  typedef struct {
    int number;
    longint boundary;
    int accepted[BLOCKS];
    int pileup[BLOCKS];
    int loss[BLOCKS];
    int dead_time[BLOCKS];
  } mark_t;

  int seed;
  mark_t marks[$];
  longint single_count[BLOCKS][$];
  bit watching;

  // Frame marks and single times from the port
  task automatic watch();
    longint packet[$];
    watching = 1'b1;
    fork
      while (watching) begin
        @(posedge u_bench.clk);
        if (u_bench.rst_n && u_bench.m_axis_tvalid && u_bench.m_axis_tready) begin
          packet.push_back(longint'(u_bench.m_axis_tdata));
          if (u_bench.m_axis_tlast) begin
            keep(packet);
            packet.delete();
          end
        end
      end
    join_none
  endtask

  function automatic void keep(input longint packet[$]);
    int kind;
    mark_t mark;
    kind = int'(packet[0][63:60]);
    if (kind == PACKET_SINGLE && packet.size() == 2 && int'(packet[0][51:47]) < BLOCKS) begin
      single_count[int'(packet[0][51:47])].push_back((packet[1] & 64'h003F_FFFF_FFFF_FFFF) >> 6);
    end
    if (kind == PACKET_FRAME_MARK && packet.size() == 2 + 2 * BLOCKS) begin
      mark.number = int'(packet[0][31:0]);
      mark.boundary = (packet[1] & 64'h003F_FFFF_FFFF_FFFF) >> 6;
      for (int b = 0; b < BLOCKS; b++) begin
        mark.accepted[b] = int'(packet[2+2*b][31:0]);
        mark.pileup[b] = int'(packet[2+2*b][63:32]);
        mark.loss[b] = int'(packet[3+2*b][31:0]);
        mark.dead_time[b] = int'(packet[3+2*b][63:32]);
      end
      marks.push_back(mark);
    end
  endfunction

  // Singles of a block whose sample count is below the given one
  function automatic int singles_before(input int block, input longint count);
    int found;
    found = 0;
    foreach (single_count[block][i]) begin
      if (single_count[block][i] < count) found++;
    end
    return found;
  endfunction

  // An accepted single has a time before the count at which it was written,
  // and one written at count N has a sample count of at least N - 256. So a
  // mark counts no single at or after its boundary and every single more
  // than 257 samples before it. Frame j falls (j + 1) frame periods after
  // the count at the run write, and dead time counts at most one instant
  // per count since then, and one more for the instant the write met.
  function automatic void check_traffic_marks();
    for (int m = 0; m < marks.size(); m++) begin
      longint run_counts;
      run_counts = (longint'(marks[m].number) + 1) * FRAME_INSTANTS;
      for (int b = 0; b < BLOCKS; b++) begin
        int lowest;
        int highest;
        lowest = singles_before(b, marks[m].boundary - HORIZON - 1);
        highest = singles_before(b, marks[m].boundary);
        if (marks[m].accepted[b] < lowest || marks[m].accepted[b] > highest) begin
          u_bench.error($sformatf(
                        "frame %0d at count %0d: block %0d ACCEPTED %0d, delivered singles give %0d to %0d",
                        marks[m].number,
                        marks[m].boundary,
                        b,
                        marks[m].accepted[b],
                        lowest,
                        highest
                        ));
        end
        if (longint'(marks[m].dead_time[b]) > run_counts + 1) begin
          u_bench.error($sformatf("frame %0d: block %0d DEAD_TIME %0d in %0d counts of the run",
                                  marks[m].number, b, marks[m].dead_time[b], run_counts));
        end
        if (m > 0 && (marks[m].accepted[b] < marks[m-1].accepted[b] ||
                      marks[m].pileup[b] < marks[m-1].pileup[b] ||
                      marks[m].loss[b] < marks[m-1].loss[b] ||
                      marks[m].dead_time[b] < marks[m-1].dead_time[b])) begin
          u_bench.error($sformatf("frame %0d: block %0d counts fell since frame %0d",
                                  marks[m].number, b, marks[m-1].number));
        end
      end
    end
  endfunction

  // With the chip quiet the counters stand still, so a mark must carry them
  function automatic void check_quiet_mark(input mark_t mark);
    string names[4] = '{"accepted", "pileup", "loss", "dead_time"};
    for (int b = 0; b < BLOCKS; b++) begin
      int carried[4];
      carried = '{mark.accepted[b], mark.pileup[b], mark.loss[b], mark.dead_time[b]};
      foreach (names[i]) begin
        if (carried[i] != u_bench.counter_of(b, names[i])) begin
          u_bench.error($sformatf("quiet frame %0d: block %0d %s %0d, the register reads %0d",
                                  mark.number, b, names[i], carried[i],
                                  u_bench.counter_of(b, names[i])));
        end
      end
    end
  endfunction

  task automatic run();
    int traffic_marks;
    int waited;

    seed = test_seed();
    u_bench.setup(seed, CYCLE_LIMIT);
    u_bench.reset_chip(4);
    u_bench.wait_release();

    // Admission losses on two blocks, so LOSS moves
    void'(kgl_seq_set("frame_period", FRAME_INSTANTS));
    for (int b = 0; b < BLOCKS; b++) begin
      if (((TOKEN_BLOCKS >> b) & 1) != 0) begin
        void'(kgl_seq_set_block(b, "token", TOKEN));
      end
    end
    u_bench.run_sequence("coinc");
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.link.set_profile(LINK_10G);
    watch();
    u_bench.run_sequence("run");
    u_bench.start_traffic("b2b_pairs", "rate=300e3;pair_time=-1:1", seed);
    u_bench.run_instants(RUN_INSTANTS);
    u_bench.stop_traffic();

    // Quiet with the run bit still set: the next marks carry the registers
    u_bench.wait_idle();
    u_bench.wait_stream_quiet();
    traffic_marks = marks.size();
    u_bench.register_value.delete();
    u_bench.model_value.delete();
    u_bench.run_sequence("counters");
    waited = 0;
    while (marks.size() < traffic_marks + QUIET_MARKS && waited < (QUIET_MARKS + 1) * FRAME_INSTANTS)
    begin
      u_bench.run_instants(1);
      waited++;
    end
    if (marks.size() < traffic_marks + QUIET_MARKS) begin
      u_bench.error($sformatf("%0d frame marks while quiet, expected %0d",
                              marks.size() - traffic_marks, QUIET_MARKS));
    end
    for (int m = traffic_marks; m < marks.size(); m++) begin
      check_quiet_mark(marks[m]);
    end

    // Singles are compared by time only when every accepted one was delivered
    u_bench.drain_and_check();
    watching = 1'b0;
    u_bench.reconcile_singles(u_bench.all_blocks());
    u_bench.check_identity(1'b0);
    for (int b = 0; b < BLOCKS; b++) begin
      if (u_bench.counter_of(b, "singles_list_drop") != 0) begin
        u_bench.error($sformatf("block %0d dropped singles-list entries, so its marks cannot be checked",
                                b));
      end
    end
    if (traffic_marks < RUN_INSTANTS / FRAME_INSTANTS - 1) begin
      u_bench.error($sformatf("%0d frame marks during the traffic", traffic_marks));
    end
    check_traffic_marks();
    for (int b = 0; b < BLOCKS; b++) begin
      if (u_bench.counter_of(b, "accepted") == 0 || u_bench.counter_of(b, "dead_time") == 0) begin
        u_bench.error($sformatf("block %0d counted no single or no dead time", b));
      end
    end
    for (int b = 0; b < BLOCKS; b++) begin
      if (((TOKEN_BLOCKS >> b) & 1) != 0 && u_bench.counter_of(b, "admission_drop") == 0) begin
        u_bench.error($sformatf("block %0d lost no single to admission", b));
      end
    end
    $display("frame counts: %0d marks during the traffic and %0d while quiet checked",
             traffic_marks, marks.size() - traffic_marks);
    u_bench.finish("tb_kgl_top_frame_counts");
  endtask
end

task automatic kgl_top_frame_counts_body();
  kgl_top_frame_counts.run();
endtask
