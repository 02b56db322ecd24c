// One kgl_merge with a model of the admit heads and a reference selection
module tb_kgl_merge_bench
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned LEVELS = $clog2(NUM_BLOCKS);
  localparam int unsigned BOUND = 256;
  localparam int unsigned INSTANT = 4;
  localparam int unsigned CAPACITY = 128;

  logic                         rst_n = 1'b1;
  kgl_count_t                   now_q = '0;
  kgl_count_t                   horizon;
  logic        [NUM_BLOCKS-1:0] head_valid = '0;
  kgl_single_t [NUM_BLOCKS-1:0] head = '0;
  logic        [NUM_BLOCKS-1:0] pending = '0;
  logic        [NUM_BLOCKS-1:0] visible_q = '0;
  logic                         pop_valid;
  logic        [   BLOCK_W-1:0] pop_block;
  logic                         single_valid;
  kgl_single_t                  single;
  logic                         single_ready = 1'b0;
  kgl_time_t                    progress;
  logic                         egress_valid;
  kgl_single_t                  egress_single;
  logic                         idle;

  assign horizon = now_q - kgl_count_t'(BOUND);

  kgl_merge #(
      .NUM_BLOCKS(NUM_BLOCKS)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .ctrl_merge_horizon       (horizon),
      .admit_merge_head_valid   (head_valid),
      .admit_merge_head         (head),
      .admit_merge_pending      (pending),
      .merge_admit_pop_valid    (pop_valid),
      .merge_admit_pop_block    (pop_block),
      .merge_coinc_single_valid (single_valid),
      .merge_coinc_single       (single),
      .coinc_merge_single_ready (single_ready),
      .merge_coinc_progress     (progress),
      .merge_egress_single_valid(egress_valid),
      .merge_egress_single      (egress_single),
      .merge_ctrl_idle          (idle)
  );

  // Stimulus settings, changed by the phases below
  int unsigned     write_percent = 0;
  int unsigned     ready_percent = 100;
  int unsigned     delay_percent = 30;
  int unsigned     time_step = INSTANT;
  int unsigned     tight_percent = 20;
  kgl_single_t     directed               [         $];

  // Admit model
  kgl_single_t     buffer                 [NUM_BLOCKS] [$];
  int unsigned     head_wait              [NUM_BLOCKS];
  kgl_time_t       last_time              [NUM_BLOCKS];
  logic            last_known             [NUM_BLOCKS];

  // Reference
  kgl_single_t     unreleased             [         $];
  kgl_time_t       last_progress;
  logic            progress_known = 1'b0;
  int unsigned     step_count = 0;
  longint unsigned cycle = 0;
  longint unsigned released = 0;
  longint unsigned accepted = 0;
  longint unsigned release_cycles         [         $];
  logic            egress_expected = 1'b0;
  kgl_single_t     egress_expected_single;

  function automatic void fail(input string what);
    $display("FAIL tb_kgl_merge: NUM_BLOCKS=%0d: %s at cycle %0d", NUM_BLOCKS, what, cycle);
    $fatal(1);
  endfunction

  function automatic logic key_before(input kgl_single_t a, input kgl_single_t b);
    return time_before(a.time_stamp, b.time_stamp) ||
        (a.time_stamp == b.time_stamp && a.block < b.block);
  endfunction

  function automatic kgl_single_t make_single(input int unsigned block, input kgl_time_t t);
    kgl_single_t s;
    s.time_stamp = t;
    s.block      = BLOCK_W'(block);
    s.crystal    = CRYSTAL_W'($urandom());
    s.energy     = ENERGY_W'($urandom());
    s.position_x = POSITION_W'($urandom());
    s.position_y = POSITION_W'($urandom());
    s.flags      = kgl_flags_t'($urandom());
    return s;
  endfunction

  // A random single of a block that is neither late nor out of block order
  function automatic kgl_single_t random_single(input int unsigned block);
    kgl_time_t t;
    t = {horizon + kgl_count_t'($urandom_range(BOUND - 1)), FRACTION_W'($urandom())};
    if (last_known[block] && !time_before(last_time[block], t)) begin
      if ($urandom_range(99) < tight_percent) begin
        t = last_time[block] + kgl_time_t'($urandom_range(64, 1));
      end else begin
        t = last_time[block] + kgl_time_t'($urandom_range(64 * 40, 64 * 24));
      end
    end
    return make_single(block, t);
  endfunction

  task automatic clear_model();
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      buffer[b].delete();
      head_wait[b]  = 0;
      last_known[b] = 1'b0;
    end
    unreleased.delete();
    directed.delete();
    progress_known  = 1'b0;
    egress_expected = 1'b0;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      clear_model();
      visible_q  <= '0;
      step_count <= 0;
    end else begin
      kgl_single_t                  expected;
      int                           index;
      logic        [NUM_BLOCKS-1:0] visible_next;

      visible_next = visible_q;

      // Release checks against the earliest single not yet released
      if (single_valid && single_ready) begin
        if (unreleased.size() == 0) begin
          fail("release with nothing buffered");
        end
        index = 0;
        for (int i = 1; i < unreleased.size(); i++) begin
          if (key_before(unreleased[i], unreleased[index])) begin
            index = i;
          end
        end
        expected = unreleased[index];
        if (single != expected) begin
          fail($sformatf(
               "released block %0d time %h, expected block %0d time %h",
               single.block,
               single.time_stamp,
               expected.block,
               expected.time_stamp
               ));
        end
        if (!count_before(single.time_stamp[TIME_W-1-:SAMPLE_COUNT_W], horizon)) begin
          fail("released a single not below the horizon");
        end
        unreleased.delete(index);
        released++;
        release_cycles.push_back(cycle);
      end

      // Singles-list copy one cycle after each release
      if (egress_valid != egress_expected) begin
        fail("singles-list copy missing or extra");
      end
      if (egress_valid && egress_single != egress_expected_single) begin
        fail("singles-list copy differs");
      end
      egress_expected <= single_valid && single_ready;
      egress_expected_single <= single;

      // Progress: below every single not yet released, never backwards
      foreach (unreleased[i]) begin
        if (!time_before(progress, unreleased[i].time_stamp)) begin
          fail($sformatf("progress %h covers unreleased time %h", progress, unreleased[i].time_stamp
               ));
        end
      end
      if (progress_known && time_before(progress, last_progress)) begin
        fail("progress went backwards");
      end
      if (step_count > 8) begin
        progress_known = 1'b1;
        last_progress  = progress;
      end

      // Pops
      if (pop_valid) begin
        int popped;
        popped = int'(pop_block);
        if (popped >= int'(NUM_BLOCKS) || !visible_q[popped]) begin
          fail("pop of a block without a visible head");
        end
        void'(buffer[popped].pop_front());
        visible_next[popped] = 1'b0;
        head_wait[popped] = ($urandom_range(99) < delay_percent) ? $urandom_range(3, 1) : 0;
      end

      // One write per cycle, as from the block builder
      begin
        kgl_single_t written;
        logic        write;
        write = 1'b0;
        if (directed.size() != 0) begin
          written = directed.pop_front();
          write   = 1'b1;
        end else if ($urandom_range(99) < write_percent && unreleased.size() < CAPACITY) begin
          written = random_single($urandom_range(NUM_BLOCKS - 1));
          write   = 1'b1;
        end
        if (write) begin
          int block;
          block = int'(written.block);
          if (count_before(written.time_stamp[TIME_W-1-:SAMPLE_COUNT_W], horizon)) begin
            fail("testbench wrote a late single");
          end
          if (!time_before(progress, written.time_stamp)) begin
            fail($sformatf(
                 "progress %h not below a legal new single %h", progress, written.time_stamp));
          end
          if (buffer[block].size() == 0 && !visible_next[block]) begin
            head_wait[block] = $urandom_range(2, 1);
          end
          buffer[block].push_back(written);
          unreleased.push_back(written);
          last_time[block]  = written.time_stamp;
          last_known[block] = 1'b1;
          accepted++;
        end
      end

      // Heads become visible after their wait
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        if (!visible_next[b] && buffer[b].size() != 0) begin
          if (head_wait[b] == 0) begin
            visible_next[b] = 1'b1;
          end else if (!(pop_valid && pop_block == BLOCK_W'(b))) begin
            head_wait[b]--;
          end
        end
      end
      visible_q  <= visible_next;

      // Time base
      step_count <= step_count + 1;
      if (step_count % time_step == time_step - 1) begin
        now_q <= now_q + 1'b1;
      end
    end
  end

  // Drive heads from the model after each edge
  always @(negedge clk) begin
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      head_valid[b] <= visible_q[b] && buffer[b].size() != 0;
      head[b]       <= (buffer[b].size() != 0) ? buffer[b][0] : '0;
      pending[b]    <= !visible_q[b] && buffer[b].size() != 0;
    end
  end

  // Ready from the coincidence side
  logic ready_hold = 1'b0;
  always @(negedge clk) begin
    single_ready <= !ready_hold && ($urandom_range(99) < ready_percent);
  end

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(input int unsigned limit);
    int unsigned waited;
    write_percent = 0;
    ready_hold = 1'b0;
    waited = 0;
    while ((directed.size() != 0 || unreleased.size() != 0 || !idle) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (unreleased.size() != 0 || !idle) begin
      fail($sformatf("drain left %0d singles", unreleased.size()));
    end
  endtask

  task automatic pulse_reset();
    #1 rst_n = 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Load the time base while idle, as an accepted sync would
  task automatic load_time(input kgl_count_t value);
    @(negedge clk);
    now_q = value;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      last_known[b] = 1'b0;
    end
    progress_known = 1'b0;
    step_count = 0;
    // The merge takes a few cycles to follow the new horizon
    repeat (4) @(posedge clk);
  endtask

  // Release rate of a backlog held back by the coincidence side
  task automatic backlog(input string name, input int unsigned blocks, input int unsigned count,
                         output real cycles_per_single);
    kgl_time_t   base;
    int unsigned first;
    ready_hold = 1'b1;
    base = {now_q, FRACTION_W'(0)};
    for (int i = 0; i < int'(count); i++) begin
      int unsigned block;
      block = (blocks == 1) ? 3 % NUM_BLOCKS : i % blocks;
      directed.push_back(make_single(block, base + kgl_time_t'(i * 64 + 1)));
    end
    // Let every single pass the horizon before releasing
    wait_cycles((count + BOUND + 16) * time_step);
    first = release_cycles.size();
    ready_hold = 1'b0;
    drain(20 * count + 1000);
    if (release_cycles.size() - first != count) begin
      fail($sformatf("%s: %0d of %0d released", name, release_cycles.size() - first, count));
    end
    cycles_per_single = real'(release_cycles[$] - release_cycles[first]) / real'(count - 1);
    $display("tb_kgl_merge: NUM_BLOCKS=%0d %s: %0d singles, %.2f cycles per single", NUM_BLOCKS,
             name, count, cycles_per_single);
  endtask

  initial begin
    real one_block_rate;
    real many_block_rate;
    done = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    load_time(kgl_count_t'(1000));
    wait_cycles(20);

    // Equal timestamps from two blocks and from every block
    begin
      kgl_time_t t;
      t = {horizon + kgl_count_t'(100), FRACTION_W'(17)};
      directed.push_back(make_single(NUM_BLOCKS - 1, t));
      directed.push_back(make_single(2, t));
      directed.push_back(make_single(NUM_BLOCKS - 2, t + 1));
      directed.push_back(make_single(0, t + 1));
      for (int b = NUM_BLOCKS - 1; b >= 0; b--) begin
        directed.push_back(make_single(b, t + 64));
      end
    end
    drain(4000);

    // Backlog release after long backpressure
    backlog("one block backlog", 1, 60, one_block_rate);
    backlog("all blocks backlog", NUM_BLOCKS, 8 * NUM_BLOCKS, many_block_rate);
    if (one_block_rate > real'(LEVELS + 2)) begin
      fail("one block backlog slower than log2(N) + 2 cycles per single");
    end
    if (many_block_rate > 1.25) begin
      fail("backlog across blocks slower than 1.25 cycles per single");
    end

    // Random traffic with backpressure
    for (int phase = 0; phase < 12; phase++) begin
      write_percent = $urandom_range(60, 5);
      ready_percent = $urandom_range(100, 30);
      delay_percent = $urandom_range(60);
      tight_percent = $urandom_range(50);
      wait_cycles($urandom_range(3000, 500));
      if (phase % 4 == 3) begin
        ready_hold = 1'b1;
        wait_cycles($urandom_range(1500, 300));
        ready_hold = 1'b0;
      end
    end
    drain(20000);

    // Sample count wrap at 2^48
    load_time(kgl_count_t'(0) - kgl_count_t'(3000));
    write_percent = 40;
    ready_percent = 70;
    wait_cycles(4 * 6000);
    drain(20000);
    if (!time_before(
            {kgl_count_t'(0) - kgl_count_t'(3000), FRACTION_W'(0)}, progress
        ) || now_q > kgl_count_t'(10000)) begin
      fail("wrap phase did not cross 2^48");
    end

    // Reset in mid-traffic
    for (int round = 0; round < 3; round++) begin
      write_percent = 50;
      ready_percent = 60;
      wait_cycles($urandom_range(2000, 200));
      pulse_reset();
      wait_cycles(5);
    end
    write_percent = 30;
    wait_cycles(3000);
    drain(20000);

    // Progress reaches the horizon once everything is out
    wait_cycles(16);
    if (progress != {horizon - 1'b1, {FRACTION_W{1'b1}}} &&
        progress != {horizon - kgl_count_t'(2), {FRACTION_W{1'b1}}}) begin
      fail($sformatf("idle progress %h, horizon %h", progress, horizon));
    end
    $display("tb_kgl_merge: NUM_BLOCKS=%0d: %0d singles accepted, %0d released", NUM_BLOCKS,
             accepted, released);
    done = 1'b1;
  end

endmodule
