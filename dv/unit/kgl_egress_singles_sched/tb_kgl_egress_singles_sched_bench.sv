// One kgl_egress_singles_sched with a model of the block queues and a reference of the block rule
module tb_kgl_egress_singles_sched_bench
  import kgl_pkg::*;
#(
    parameter int unsigned NUM_BLOCKS = 16
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned QUEUE_COUNT_W = 4;
  localparam int unsigned INDEX_W = $clog2(NUM_BLOCKS);
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned CHOICE_DEPTH = 2;
  localparam int unsigned ERROR_LIMIT = 200;
  localparam int unsigned WAIT_LIMIT = 100_000;

  typedef enum int {
    ARRIVE_NONE,
    ARRIVE_BACKLOG,
    ARRIVE_RANDOM
  } arrival_mode_e;

  logic                                     rst_n = 1'b1;
  logic [NUM_BLOCKS-1:0][     WEIGHT_W-1:0] weight = '0;
  logic [NUM_BLOCKS-1:0][QUEUE_COUNT_W-1:0] unclaimed = '0;
  logic                                     sched_take;
  logic [   INDEX_W-1:0]                    sched_take_block;
  logic                                     head_valid;
  logic [   INDEX_W-1:0]                    head_block;
  logic                                     head_take = 1'b0;

  kgl_egress_singles_sched #(
      .NUM_BLOCKS   (NUM_BLOCKS),
      .QUEUE_COUNT_W(QUEUE_COUNT_W)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .weight          (weight),
      .unclaimed       (unclaimed),
      .sched_take      (sched_take),
      .sched_take_block(sched_take_block),
      .head_valid      (head_valid),
      .head_block      (head_block),
      .head_take       (head_take)
  );

  // Stimulus settings, changed by the cases below
  arrival_mode_e                    arrival_mode = ARRIVE_NONE;
  logic            [NUM_BLOCKS-1:0] arrival_blocks = '1;
  int unsigned                      arrival_percent = 0;
  int                               inject_block = -1;
  int unsigned                      take_percent = 100;
  logic                             take_hold = 1'b0;
  int unsigned                      weight_setting             [NUM_BLOCKS];
  logic                             sequence_check = 1'b0;
  logic                             bound_check = 1'b0;
  int                               backlog_sequence           [         $];

  // Reference scheduler and choice queue
  int                               reference_round;
  int                               reference_last;
  logic                             diverged;
  int                               choice                     [         $];
  int                               taken                      [         $];
  int unsigned                      period_takes               [NUM_BLOCKS];
  int unsigned                      periods;
  int unsigned                      others_served              [NUM_BLOCKS];
  logic                             rst_n_previous = 1'b0;

  // Statistics
  string                            case_name = "start";
  int unsigned                      case_errors                [string];
  longint unsigned                  cycle = 0;
  longint unsigned                  takes = 0;
  int unsigned                      cases = 0;
  int unsigned                      full_cycles = 0;
  int unsigned                      full_takes = 0;
  int unsigned                      first_cycles = 0;
  int unsigned                      resets = 0;
  int unsigned                      weight_changes = 0;
  int unsigned                      worst_wait = 0;
  int unsigned                      worst_wait_bound = 0;
  real                              worst_wait_share = 0.0;

  function automatic void report(input string kind, input string what);
    errors++;
    if (case_errors.exists(kind)) begin
      case_errors[kind]++;
    end else begin
      case_errors[kind] = 1;
      $display("FAIL tb_kgl_egress_singles_sched: NUM_BLOCKS=%0d case \"%s\" cycle %0d: %s",
               NUM_BLOCKS, case_name, cycle, what);
    end
    if (errors > ERROR_LIMIT) begin
      $display("FAIL tb_kgl_egress_singles_sched: NUM_BLOCKS=%0d: too many errors", NUM_BLOCKS);
      $fatal(1);
    end
  endfunction

  function automatic int unsigned effective_weight(input int block);
    return (weight[block] == '0) ? 1 : int'(weight[block]);
  endfunction

  function automatic int unsigned setting_weight(input int block);
    return (weight_setting[block] == 0) ? 1 : weight_setting[block];
  endfunction

  function automatic int unsigned random_weight();
    int unsigned kind;
    kind = $urandom_range(9);
    case (kind)
      0: return 0;
      1: return 1;
      2: return 2;
      3: return 17;
      4: return 255;
      5, 6: return $urandom_range(8, 1);
      7: return $urandom_range(40, 3);
      default: return $urandom_range(255);
    endcase
  endfunction

  function automatic string list_text(input int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", values[i])};
    return text;
  endfunction

  function automatic string state_text();
    int weights[$];
    int counts[$];
    int recent[$];
    string weight_text;
    string count_text;
    string recent_text;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      weights.push_back(int'(weight[b]));
      counts.push_back(int'(unclaimed[b]));
    end
    for (int i = (taken.size() > 12) ? taken.size() - 12 : 0; i < taken.size(); i++) begin
      recent.push_back(taken[i]);
    end
    weight_text = list_text(weights);
    count_text  = list_text(counts);
    recent_text = list_text(recent);
    return $sformatf(
        "weight [%s] unclaimed [%s] reference round %0d last take %0d, last takes since reset [%s]",
        weight_text,
        count_text,
        reference_round,
        reference_last,
        recent_text
    );
  endfunction

  // The block rule: the first visit after the last take whose block has a
  // single waiting, in the current round or else at the start of the next
  function automatic void reference_pick(output int round, output int block);
    round = reference_round;
    for (int b = reference_last + 1; b < int'(NUM_BLOCKS); b++) begin
      if (unclaimed[b] != '0 && effective_weight(b) >= reference_round) begin
        block = b;
        return;
      end
    end

    round = 1;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      if (unclaimed[b] != '0 && effective_weight(b) > reference_round) begin
        round = reference_round + 1;
      end
    end
    block = -1;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      if (unclaimed[b] != '0 && effective_weight(b) >= round) begin
        block = b;
        return;
      end
    end
  endfunction

  // Takes of a backlogged set in one cycle of rounds, from the weights alone
  task automatic build_backlog_sequence();
    int unsigned most;
    backlog_sequence.delete();
    most = 1;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      if (arrival_blocks[b] && setting_weight(b) > most) most = setting_weight(b);
    end
    for (int round = 1; round <= int'(most); round++) begin
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        if (arrival_blocks[b] && setting_weight(b) >= round) backlog_sequence.push_back(b);
      end
    end
  endtask

  task automatic reset_reference();
    reference_round = 1;
    reference_last  = -1;
    diverged        = 1'b0;
    choice.delete();
    taken.delete();
    periods = 0;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      period_takes[b]  = 0;
      others_served[b] = 0;
    end
  endtask

  // Queue counts, choice queue and checks at every edge
  always @(posedge clk) begin : model
    int unsigned next_count    [NUM_BLOCKS];
    logic        any_waiting;
    logic        take_expected;
    int          pick_round;
    int          pick_block;
    int          taken_block;
    logic        take_valid;
    string       first_note;
    logic        unknown;

    cycle <= cycle + 1;
    first_note = "";
    if (!rst_n_previous) first_note = " in the first cycle after reset";
    any_waiting = 1'b0;
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      next_count[b] = int'(unclaimed[b]);
      if (unclaimed[b] != '0) any_waiting = 1'b1;
    end
    take_valid  = 1'b0;
    taken_block = -1;

    if (!rst_n) begin
      if (sched_take !== 1'b0 || head_valid !== 1'b0) begin
        report("reset", $sformatf(
               "sched_take %b head_valid %b while in reset", sched_take, head_valid));
      end
      reset_reference();
    end else begin
      // Outputs known
      unknown = $isunknown(sched_take) || $isunknown(head_valid);
      if (sched_take === 1'b1 && $isunknown(sched_take_block)) unknown = 1'b1;
      if (head_valid === 1'b1 && $isunknown(head_block)) unknown = 1'b1;
      if (unknown) begin
        report("unknown", $sformatf(
               "unknown output: sched_take %b block %b head_valid %b block %b",
               sched_take,
               sched_take_block,
               head_valid,
               head_block
               ));
      end

      // Head of the choice queue
      if (head_valid !== (choice.size() != 0)) begin
        report("head valid", $sformatf(
               "head_valid %b with %0d choices held", head_valid, choice.size()));
      end else if (head_valid && int'(head_block) != choice[0]) begin
        report(
            "head block", $sformatf(
            "head_block %0d, expected %0d, %0d choices held", head_block, choice[0], choice.size()
            ));
      end

      // Take timing
      if (!rst_n_previous && any_waiting) first_cycles++;
      // The choice queue's ready is registered: it refuses a take while full,
      // even with a pop in the same cycle, and in the first cycle after reset
      take_expected = any_waiting && choice.size() < CHOICE_DEPTH && rst_n_previous;
      if (any_waiting && choice.size() == CHOICE_DEPTH && head_take) begin
        full_cycles++;
        if (sched_take === 1'b1) full_takes++;
      end
      if (sched_take !== take_expected) begin
        report("take", $sformatf(
               "sched_take %b, expected %b (%0d choices held, head_take %b)%s, %s",
               sched_take,
               take_expected,
               choice.size(),
               head_take,
               first_note,
               state_text()
               ));
      end

      // Choice against the reference
      if (any_waiting) reference_pick(pick_round, pick_block);
      if (sched_take === 1'b1 && !$isunknown(sched_take_block)) begin
        taken_block = int'(sched_take_block);
        if (taken_block >= int'(NUM_BLOCKS) || unclaimed[taken_block] == '0) begin
          report("take empty", $sformatf(
                 "take from block %0d with nothing waiting, %s", taken_block, state_text()));
          diverged = 1'b1;
        end else begin
          take_valid = 1'b1;
        end
      end
      if (take_valid) begin
        takes++;
        if (!diverged && taken_block != pick_block) begin
          report("choice", $sformatf(
                 "took block %0d, expected block %0d in round %0d%s, %s",
                 taken_block,
                 pick_block,
                 pick_round,
                 first_note,
                 state_text()
                 ));
          diverged = 1'b1;
        end
        if (!diverged) begin
          reference_round = pick_round;
          reference_last  = pick_block;
        end

        // Backlog sequence and whole cycles of rounds
        if (sequence_check && !diverged) begin
          int expected;
          expected = backlog_sequence[taken.size()%backlog_sequence.size()];
          if (taken_block != expected) begin
            report("sequence", $sformatf(
                   "take %0d of the backlog went to block %0d, expected %0d, %s",
                   taken.size(),
                   taken_block,
                   expected,
                   state_text()
                   ));
            diverged = 1'b1;
          end
          period_takes[taken_block]++;
          if ((taken.size() + 1) % backlog_sequence.size() == 0) begin
            for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
              if (period_takes[b] != (arrival_blocks[b] ? effective_weight(b) : 0)) begin
                report("share", $sformatf(
                       "block %0d took %0d singles in cycle of rounds %0d, weight %0d",
                       b,
                       period_takes[b],
                       periods,
                       weight[b]
                       ));
              end
              period_takes[b] = 0;
            end
            periods++;
          end
        end
        taken.push_back(taken_block);
        next_count[taken_block]--;
      end

      // Service bound, counted in takes while a block waits
      if (bound_check && !diverged) begin
        int unsigned total;
        int unsigned bound;
        total = 0;
        for (int b = 0; b < int'(NUM_BLOCKS); b++) total += effective_weight(b);
        for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
          if (unclaimed[b] == '0) begin
            others_served[b] = 0;
          end else if (take_valid && taken_block == b) begin
            bound = total - effective_weight(b);
            if (real'(others_served[b]) / real'(bound) > worst_wait_share) begin
              worst_wait_share = real'(others_served[b]) / real'(bound);
            end
            if (others_served[b] > worst_wait) begin
              worst_wait = others_served[b];
              worst_wait_bound = bound;
            end
            others_served[b] = 0;
          end else if (take_valid) begin
            bound = total - effective_weight(b);
            others_served[b]++;
            if (others_served[b] > bound) begin
              report("bound", $sformatf(
                     "block %0d waited through %0d takes of other blocks, bound %0d, %s",
                     b,
                     others_served[b],
                     bound,
                     state_text()
                     ));
            end
          end
        end
      end

      // Choice queue
      if (choice.size() != 0 && head_take) void'(choice.pop_front());
      if (take_valid) begin
        choice.push_back(taken_block);
        if (choice.size() > CHOICE_DEPTH) begin
          report("overflow", $sformatf("take with %0d choices held", choice.size() - 1));
          void'(choice.pop_back());
        end
      end
    end
    rst_n_previous <= rst_n;

    // One arrival per cycle at most, also while the scheduler is in reset
    if (inject_block >= 0 && next_count[inject_block] < QUEUE_DEPTH) begin
      next_count[inject_block]++;
      inject_block = -1;
    end else if (arrival_mode == ARRIVE_BACKLOG) begin
      int lowest;
      int start;
      lowest = -1;
      start  = $urandom_range(NUM_BLOCKS - 1);
      for (int i = 0; i < int'(NUM_BLOCKS); i++) begin
        int b;
        b = (start + i) % NUM_BLOCKS;
        if (arrival_blocks[b] && next_count[b] < QUEUE_DEPTH &&
            (lowest < 0 || next_count[b] < next_count[lowest])) begin
          lowest = b;
        end
      end
      if (lowest >= 0) next_count[lowest]++;
    end else if (arrival_mode == ARRIVE_RANDOM && $urandom_range(99) < arrival_percent) begin
      int open[$];
      for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
        if (arrival_blocks[b] && next_count[b] < QUEUE_DEPTH) open.push_back(b);
      end
      if (open.size() != 0) next_count[open[$urandom_range(open.size()-1)]]++;
    end

    // Registered inputs
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      unclaimed[b] <= QUEUE_COUNT_W'(next_count[b]);
      weight[b]    <= WEIGHT_W'(weight_setting[b]);
    end
    head_take <= !take_hold && $urandom_range(99) < take_percent;
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_takes(input int unsigned count);
    longint unsigned target;
    int unsigned     waited;
    target = takes + longint'(count);
    waited = 0;
    while (takes < target && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (takes < target) report("progress", $sformatf("%0d takes missing", target - takes));
    @(negedge clk);
  endtask

  function automatic logic all_full();
    for (int b = 0; b < int'(NUM_BLOCKS); b++) begin
      if (arrival_blocks[b] && unclaimed[b] != QUEUE_COUNT_W'(QUEUE_DEPTH)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Asynchronous assertion at a random point of the cycle, release at a
  // falling edge so the next cycle is the first one out of reset
  task automatic assert_reset();
    int unsigned phase;
    @(posedge clk);
    phase = $urandom_range(2);
    case (phase)
      0: #0.5;
      1: #1.5;
      default: #3.3;
    endcase
    rst_n = 1'b0;
    resets++;
    #0.25;
    if (sched_take !== 1'b0 || head_valid !== 1'b0) begin
      report("reset", $sformatf(
             "sched_take %b head_valid %b right after reset assertion", sched_take, head_valid));
    end
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic pulse_reset();
    assert_reset();
    repeat ($urandom_range(3, 1)) @(posedge clk);
    release_reset();
  endtask

  // A case starts from reset with the queues filled as its mode asks
  task automatic start_case(input string name);
    int unsigned waited;
    case_name = name;
    cases++;
    assert_reset();
    wait_cycles(2);
    waited = 0;
    while (arrival_mode == ARRIVE_BACKLOG && !all_full() && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    release_reset();
  endtask

  task automatic finish_case();
    foreach (case_errors[kind]) begin
      if (case_errors[kind] > 1) begin
        $display("FAIL tb_kgl_egress_singles_sched: NUM_BLOCKS=%0d case \"%s\": %0d more %s errors",
                 NUM_BLOCKS, case_name, case_errors[kind] - 1, kind);
      end
    end
    case_errors.delete();
    sequence_check = 1'b0;
    bound_check = 1'b0;
    take_hold = 1'b0;
    inject_block = -1;
  endtask

  task automatic drain();
    int unsigned waited;
    logic        empty;
    arrival_mode = ARRIVE_NONE;
    take_hold = 1'b0;
    take_percent = 100;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      empty = choice.size() == 0 && !head_valid;
      for (int b = 0; b < int'(NUM_BLOCKS); b++) if (unclaimed[b] != '0) empty = 1'b0;
    end while (!empty && waited < WAIT_LIMIT);
    if (!empty) report("drain", $sformatf("queues not drained, %s", state_text()));
  endtask

  // Every queue of a set backlogged, checked take by take against the
  // sequence the weights give and over whole cycles of rounds
  task automatic backlog_case(input string name, input int unsigned weights[NUM_BLOCKS],
                              input logic [NUM_BLOCKS-1:0] blocks, input int unsigned percent,
                              input int unsigned resets_inside);
    int unsigned count;
    weight_setting = weights;
    arrival_blocks = blocks;
    arrival_mode   = ARRIVE_BACKLOG;
    take_percent   = percent;
    build_backlog_sequence();
    start_case(name);
    sequence_check = 1'b1;
    bound_check = 1'b1;
    count = 3 * backlog_sequence.size();
    if (count < 300) count = 300;

    // Resets inside the case restart the sequence at its first take
    for (int i = 0; i < int'(resets_inside); i++) begin
      wait_takes($urandom_range(3 * backlog_sequence.size() / 2, 1));
      if ($urandom_range(1) == 0) begin
        take_hold = 1'b1;
        wait_cycles(4);
      end
      pulse_reset();
      take_hold = 1'b0;
    end
    wait_takes(count);
    if (periods < 3) report("periods", $sformatf("only %0d whole cycles of rounds", periods));
    finish_case();
  endtask

  task automatic random_backlog_case(input string name, input int unsigned resets_inside);
    int unsigned weights[NUM_BLOCKS];
    foreach (weights[b]) weights[b] = random_weight();
    backlog_case(name, weights, '1, ($urandom_range(1) != 0) ? 100 : $urandom_range(95, 30),
                 resets_inside);
  endtask

  // Sparse random arrivals with backpressure and constant weights
  task automatic sparse_case(input string name, input int unsigned resets_inside);
    int unsigned spread;
    foreach (weight_setting[b]) weight_setting[b] = random_weight();
    spread = $urandom_range(2);
    case (spread)
      0: arrival_blocks = '1;
      1: arrival_blocks = NUM_BLOCKS'({$urandom(), $urandom()});
      default: begin
        arrival_blocks = '0;
        arrival_blocks[$urandom_range(NUM_BLOCKS-1)] = 1'b1;
        arrival_blocks[$urandom_range(NUM_BLOCKS-1)] = 1'b1;
      end
    endcase
    if (arrival_blocks == '0) arrival_blocks[0] = 1'b1;
    arrival_mode    = ARRIVE_RANDOM;
    arrival_percent = $urandom_range(90, 2);
    take_percent    = $urandom_range(100, 20);
    start_case(name);
    bound_check = 1'b1;
    for (int part = 0; part < 4; part++) begin
      wait_cycles($urandom_range(1500, 300));
      if (part < int'(resets_inside)) begin
        pulse_reset();
      end else if (part == 2) begin
        take_hold = 1'b1;
        wait_cycles($urandom_range(200, 20));
        take_hold = 1'b0;
      end
      arrival_percent = $urandom_range(90, 2);
    end
    drain();
    finish_case();
  endtask

  // Weights changed under traffic, from the round and position reached
  task automatic change_weights();
    @(negedge clk);
    if ($urandom_range(2) == 0) begin
      foreach (weight_setting[b]) weight_setting[b] = random_weight();
    end else begin
      weight_setting[$urandom_range(NUM_BLOCKS-1)] = random_weight();
    end
    weight_changes++;
  endtask

  task automatic changing_case(input string name, input logic backlogged,
                               input int unsigned changes, input int unsigned resets_inside);
    foreach (weight_setting[b]) weight_setting[b] = random_weight();
    arrival_blocks  = '1;
    arrival_mode    = backlogged ? ARRIVE_BACKLOG : ARRIVE_RANDOM;
    arrival_percent = $urandom_range(95, 20);
    take_percent    = $urandom_range(100, 40);
    start_case(name);
    for (int i = 0; i < int'(changes); i++) begin
      int unsigned gap;
      gap = $urandom_range(3);
      case (gap)
        0: wait_cycles(1);
        1: wait_cycles($urandom_range(10, 2));
        default: wait_cycles($urandom_range(400, 10));
      endcase
      change_weights();
      if (i % 16 == 15 && resets_inside != 0) begin
        pulse_reset();
      end
    end
    wait_cycles(200);
    if (!backlogged) drain();
    finish_case();
  endtask

  // One block empty while every other one is backlogged, fed one single at
  // a time at random points of the cycle of rounds
  task automatic bound_case(input string name, input int target);
    int unsigned weights[NUM_BLOCKS];
    foreach (weights[b]) weights[b] = random_weight();
    weight_setting = weights;
    arrival_blocks = '1;
    arrival_blocks[target] = 1'b0;
    arrival_mode = ARRIVE_BACKLOG;
    take_percent = ($urandom_range(1) != 0) ? 100 : $urandom_range(95, 50);
    start_case(name);
    bound_check = 1'b1;
    for (int i = 0; i < 12; i++) begin
      int unsigned waited;
      wait_cycles($urandom_range(3 * NUM_BLOCKS * 8, 1));
      @(negedge clk);
      inject_block = target;
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while ((inject_block >= 0 || unclaimed[target] != '0) && waited < WAIT_LIMIT);
      if (unclaimed[target] != '0) report("served", $sformatf("block %0d never served", target));
    end
    finish_case();
  endtask

  initial begin
    int unsigned                  weights[NUM_BLOCKS];
    logic        [NUM_BLOCKS-1:0] blocks;
    int                           literal[         9];
    done   = 1'b0;
    errors = 0;
    foreach (weight_setting[b]) weight_setting[b] = 0;
    reset_reference();
    rst_n = 1'b0;
    wait_cycles(3);
    release_reset();
    wait_cycles(4);

    // Backlogged queues: the example of the rules with idle heavy blocks
    foreach (weights[b]) weights[b] = 255;
    weights[0] = 1;
    weights[1] = 3;
    weights[2] = 2;
    blocks = '0;
    blocks[2:0] = '1;
    backlog_case("backlog example 1 3 2", weights, blocks, 100, 0);
    literal = '{0, 1, 2, 1, 2, 1, 0, 1, 2};
    begin
      int   observed[$];
      logic same;
      same = taken.size() >= 9;
      for (int i = 0; i < 9 && i < taken.size(); i++) begin
        observed.push_back(taken[i]);
        if (taken[i] != literal[i]) same = 1'b0;
      end
      if (!same) report("example", $sformatf("example served [%s]", list_text(observed)));
    end

    // Backlogged queues: fixed weight sets
    foreach (weights[b]) weights[b] = 0;
    backlog_case("backlog all 0", weights, '1, 100, 0);
    foreach (weights[b]) weights[b] = 1;
    backlog_case("backlog all 1", weights, '1, 60, 0);
    foreach (weights[b]) weights[b] = 2;
    backlog_case("backlog all 2", weights, '1, 100, 0);
    foreach (weights[b]) weights[b] = 17;
    backlog_case("backlog all 17", weights, '1, 80, 0);
    foreach (weights[b])
    weights[b] = (b % 5 == 0) ? 0 : (b % 5 == 1) ? 1 : (b % 5 == 2) ? 2 : (b % 5 == 3) ? 17 : 255;
    backlog_case("backlog 0 1 2 17 255", weights, '1, 100, 0);
    foreach (weights[b]) weights[b] = 0;
    weights[NUM_BLOCKS-1] = 255;
    backlog_case("backlog last 255", weights, '1, 100, 0);
    foreach (weights[b]) weights[b] = 1;
    weights[0] = 255;
    weights[NUM_BLOCKS-1] = 2;
    backlog_case("backlog first 255", weights, '1, 70, 0);
    foreach (weights[b]) weights[b] = 255;
    backlog_case("backlog all 255", weights, '1, 100, 0);
    for (int i = 0; i < 6; i++) random_backlog_case($sformatf("backlog random %0d", i), 0);

    // Sparse arrivals with backpressure
    for (int i = 0; i < 10; i++) sparse_case($sformatf("sparse %0d", i), 0);

    // Weight changes in mid-run, from a late round of heavy weights first
    foreach (weight_setting[b]) weight_setting[b] = 255;
    arrival_blocks = '1;
    arrival_mode   = ARRIVE_BACKLOG;
    take_percent   = 100;
    start_case("weights 255 to 1 to 17 in mid-round");
    wait_takes(100 * NUM_BLOCKS + $urandom_range(NUM_BLOCKS - 1));
    foreach (weight_setting[b]) weight_setting[b] = 1;
    weight_changes++;
    wait_takes(3 * NUM_BLOCKS + 1);
    foreach (weight_setting[b]) weight_setting[b] = 17;
    weight_changes++;
    wait_takes(20 * NUM_BLOCKS);
    finish_case();
    for (int i = 0; i < 4; i++) changing_case($sformatf("changing backlog %0d", i), 1'b1, 40, 0);
    for (int i = 0; i < 4; i++) changing_case($sformatf("changing sparse %0d", i), 1'b0, 40, 0);

    // Resets in mid-traffic, each followed by a take in the first cycle
    for (int i = 0; i < 3; i++) random_backlog_case($sformatf("backlog with resets %0d", i), 3);
    for (int i = 0; i < 3; i++) sparse_case($sformatf("sparse with resets %0d", i), 2);
    changing_case("changing with resets", 1'b1, 48, 1);

    // Service bound with one block fed a single at a time
    bound_case("bound first block", 0);
    bound_case("bound last block", NUM_BLOCKS - 1);
    bound_case("bound random block", $urandom_range(NUM_BLOCKS - 1));

    if (first_cycles < resets / 2) begin
      report(
          "coverage", $sformatf(
          "%0d first cycles after reset had a single waiting, of %0d resets", first_cycles, resets
          ));
    end
    $display(
        "tb_kgl_egress_singles_sched: NUM_BLOCKS=%0d: %0d cases, %0d takes, %0d weight changes",
        NUM_BLOCKS, cases, takes, weight_changes);
    $display(
        "tb_kgl_egress_singles_sched: NUM_BLOCKS=%0d: %0d resets, %0d with a take due next cycle",
        NUM_BLOCKS, resets, first_cycles);
    $display(
        "tb_kgl_egress_singles_sched: NUM_BLOCKS=%0d: worst wait %0d takes, bound %0d, share %.2f",
        NUM_BLOCKS, worst_wait, worst_wait_bound, worst_wait_share);
    $display(
        "tb_kgl_egress_singles_sched: NUM_BLOCKS=%0d: full with head_take %0d cycles, taken %0d",
        NUM_BLOCKS, full_cycles, full_takes);
    done = 1'b1;
  end

endmodule
