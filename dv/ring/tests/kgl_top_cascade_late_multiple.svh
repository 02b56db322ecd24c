// Late and missing singles inside multiples under kill all and highest energy
`include "kgl_ring_fault_common.svh"

task automatic kgl_top_cascade_late_multiple_body();
  localparam int RUN_INSTANTS = 800;
  localparam int ROUNDS = 3;
  localparam int CASCADE_STALL_CYCLES = 4000;
  localparam int OUTPUT_STALL_CYCLES = 8000;
  localparam longint unsigned CYCLE_LIMIT = 1_500_000;

  int seed;
  string options;
  int policies[2] = '{POLICY_KILL_ALL, POLICY_HIGHEST};
  fault_counts_t start_counts;
  fault_counts_t end_counts;

  seed = test_seed();
  fault_unique = 1'b1;
  fault_setup(seed, CYCLE_LIMIT, POLICY_KILL_ALL, 1'b0, 64);
  set_links(100, seed == 2 ? 60 : 0, 0, 1);

  // Twins on the two chips see the same pulses, so every pair has a twin pair
  // on the other chip within the window and the four singles form a multiple
  options = "rate=150e3;pair_rate=2e6;pair_time=-1:1";

  foreach (policies[p]) begin
    string when;
    int model_records[CHIPS];
    int stream_records[CHIPS];
    int model_errors[CHIPS];
    when = p == 0 ? "kill all" : "highest energy";

    if (p != 0) begin
      void'(kgl_seq_set("policy", policies[p]));
      sequence_both("coinc");
      sync_both();
    end
    fault_clear_records();
    fault_read(start_counts);
    for (int chip = 0; chip < CHIPS; chip++) begin
      int model;
      model = chip == 0 ? u_chip0.model : u_chip1.model;
      model_records[chip] = kgl_dpi_global_counter(model, PROMPTS) +
          kgl_dpi_global_counter(model, DELAYED);
      stream_records[chip] = chip == 0 ?
          u_chip0.packets[PACKET_PROMPT] + u_chip0.packets[PACKET_DELAYED] :
          u_chip1.packets[PACKET_PROMPT] + u_chip1.packets[PACKET_DELAYED];
      model_errors[chip] = kgl_dpi_check_errors(model);
    end

    // Case 5: chip 0's cascade output stalls with its singles unsent. Case 6:
    // chip 0's output stream stalls, so remote singles wait in its receive
    // FIFO until the floor passes them.
    sequence_both("run");
    start_both("b2b_pairs", options, options, 2 * seed + p);
    for (int round = 0; round < ROUNDS; round++) begin
      u_chip0.run_instants(RUN_INSTANTS);
      fault_stall_cascade(0, CASCADE_STALL_CYCLES);
      u_chip0.run_instants(RUN_INSTANTS);
      fault_stall_output(0, OUTPUT_STALL_CYCLES);
    end
    u_chip0.run_instants(RUN_INSTANTS);
    stop_both();
    fault_drain();
    fault_read(end_counts);
    $display("%s: %s", when, fault_text(end_counts, 0));
    $display("%s: %s", when, fault_text(end_counts, 1));

    // Records the whole ring has and the chip left out are reported by the
    // stream checker one by one, and those still expected at the end as one.
    // Any other report is a record that the whole ring does not have.
    kgl_dpi_finish(u_chip0.model);
    kgl_dpi_finish(u_chip1.model);
    for (int chip = 0; chip < CHIPS; chip++) begin
      int model;
      int left_prompt;
      int left_delayed;
      int reports;
      int missing;
      int extra;
      int rtl_prompts;
      int rtl_delayed;
      model = chip == 0 ? u_chip0.model : u_chip1.model;
      left_prompt = kgl_dpi_expect_count(model, CLASS_PROMPT, 0);
      left_delayed = kgl_dpi_expect_count(model, CLASS_DELAYED, 0);
      reports = kgl_dpi_check_finish(model) - model_errors[chip];
      model_records[chip] = kgl_dpi_global_counter(model, PROMPTS) +
          kgl_dpi_global_counter(model, DELAYED) - model_records[chip];
      stream_records[chip] = (chip == 0 ?
          u_chip0.packets[PACKET_PROMPT] + u_chip0.packets[PACKET_DELAYED] :
          u_chip1.packets[PACKET_PROMPT] + u_chip1.packets[PACKET_DELAYED]) - stream_records[chip];
      missing = model_records[chip] - stream_records[chip];
      extra = reports - missing - (left_prompt > 0 ? 1 : 0) - (left_delayed > 0 ? 1 : 0) +
          left_prompt + left_delayed;
      $display("%s: chip %0d reported %0d records, the whole ring %0d, %0d checker reports",
               when, chip, stream_records[chip], model_records[chip], reports);
      if (extra != 0 || missing < 0) begin
        error($sformatf("%s: chip %0d reported records that the whole ring does not (%0d checker reports for %0d missing records)",
                        when, chip, reports, missing));
        $display("%s", kgl_dpi_check_message(model));
      end

      // A missing record was withheld or lacks a remote single the chip never
      // took, and each such single is B of at most one prompt and one delayed record
      if (missing > fault_delta(start_counts, end_counts, chip, FAULT_PAIR_LOST) +
          2 * (fault_delta(start_counts, end_counts, chip, FAULT_RX_LATE) +
               fault_delta(start_counts, end_counts, chip, FAULT_RX_LOST))) begin
        error($sformatf("%s: chip %0d misses %0d records, CASC_PAIR_LOST %0d, late %0d, lost %0d",
                        when, chip, missing, fault_delta(start_counts, end_counts, chip, FAULT_PAIR_LOST),
                        fault_delta(start_counts, end_counts, chip, FAULT_RX_LATE), fault_delta(
                        start_counts, end_counts, chip, FAULT_RX_LOST)));
      end

      // No record is dropped inside the chip
      read_raw(chip, PROMPTS, rtl_prompts);
      read_raw(chip, DELAYED, rtl_delayed);
      if (rtl_prompts != (chip == 0 ? u_chip0.packets[PACKET_PROMPT] : u_chip1.packets[PACKET_PROMPT])
          || rtl_delayed != (chip == 0 ? u_chip0.packets[PACKET_DELAYED] :
                             u_chip1.packets[PACKET_DELAYED])) begin
        error($sformatf("%s: chip %0d PROMPTS %0d and DELAYED %0d against its stream", when, chip,
                        rtl_prompts, rtl_delayed));
      end
    end

    // The checker reports above are the withheld and lost records, judged here
    u_chip0.errors -= u_chip0.stream_errors;
    u_chip1.errors -= u_chip1.stream_errors;
    u_chip0.stream_errors = 0;
    u_chip1.stream_errors = 0;
    u_chip0.model_errors_seen = kgl_dpi_check_errors(u_chip0.model);
    u_chip1.model_errors_seen = kgl_dpi_check_errors(u_chip1.model);

    // Chip 1 timed out on chip 0's stalled output, and under both policies
    // every own candidate across a time-out span is withheld
    if (fault_delta(start_counts, end_counts, 1, FAULT_PAIR_LOST) == 0) begin
      error($sformatf("%s: chip 1 withheld no candidate across chip 0's stalls", when));
    end
    fault_check_balance(start_counts, end_counts, when);
    $display("%s: %0d and %0d records, no single in two of them: %0s", when, fault_records[0],
             fault_records[1], fault_reuse == 0 ? "yes" : "no");
  end
  // The block counters are not read here, because the global ones differ from the model
  fault_check_link(end_counts, "late multiples", 1'b0);
  fault_check_order("late multiples");
  finish_ring("tb_kgl_top_cascade_late_multiple");
endtask
