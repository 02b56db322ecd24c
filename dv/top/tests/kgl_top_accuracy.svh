// Target 1 through the whole chip: isolated pulses from 5% to 95% of full scale against the double-precision chain
if (1) begin : kgl_top_accuracy
  localparam int MEASURED = 0;
  localparam int CHANNELS = 4;
  localparam int SETTLE_CYCLES = 4000;
  localparam int SWEEP_INSTANTS = 46_000;
  localparam longint unsigned CYCLE_LIMIT = 600_000;

  int seed;
  int codes_file;
  bit recording;
  longint first_count;
  longint rows;
  longint count;
  bit started;
  int codes[CHANNELS];
  string script;

  // Raw codes of the measured lane, one row per instant with its time stamp
  // (the count in the cycle that receives channel 0)
  task automatic record_codes();
    recording = 1'b1;
    started = 1'b0;
    rows = 0;
    fork
      while (recording) begin
        @(negedge u_bench.clk);
        if (u_bench.live && u_bench.lane_valid[MEASURED]) begin
          codes[u_bench.lane_tag[2*MEASURED+:2]] =
              int'(u_bench.lane_sample[MEASURED*SAMPLE_WIDTH+:SAMPLE_WIDTH]);
          if (u_bench.lane_tag[2*MEASURED+:2] == 2'd0) begin
            count = kgl_dpi_count(u_bench.model);
            started = 1'b1;
          end
          if (started && u_bench.lane_tag[2*MEASURED+:2] == 2'(CHANNELS - 1)) begin
            if (rows == 0) first_count = count;
            if (count != first_count + rows) begin
              u_bench.error($sformatf("instant at count %0d after %0d rows from %0d", count, rows,
                                      first_count));
            end
            $fdisplay(codes_file, "%0d %0d %0d %0d %0d", count, codes[0], codes[1], codes[2],
                      codes[3]);
            rows++;
          end
        end
      end
    join_none
  endtask

  // The seeds of one test run side by side in one folder, so each keeps files of its own
  function automatic string file_name(input string kind);
    return $sformatf("accuracy_seed%0d.%s", seed, kind);
  endfunction

  // Register values of the measured block for the chain, by name
  task automatic write_config(input string path);
    string names[6] = '{"BLK_CTRL", "WINDOWS", "CFT", "HOLDOFF", "BASELINE", "ARRIVAL_THRESH"};
    int offsets[6] = '{'h00, 'h04, 'h08, 'h0C, 'h10, 'h14};
    string channel_names[4] = '{"CHANNEL", "INV_TAU1", "INV_TAU2", "THRESH"};
    int channel_offsets[4] = '{'h30, 'h40, 'h50, 'h60};
    int file;
    int value;
    file = $fopen(path, "w");
    foreach (names[i]) begin
      u_bench.read_register('h1000 + 'h100 * MEASURED + offsets[i], value);
      $fdisplay(file, "%s 0x%08h", names[i], value);
    end
    foreach (channel_names[i]) begin
      for (int c = 0; c < CHANNELS; c++) begin
        u_bench.read_register('h1000 + 'h100 * MEASURED + channel_offsets[i] + 4 * c, value);
        $fdisplay(file, "%s_%0d 0x%08h", channel_names[i], c, value);
      end
    end
    $fclose(file);
  endtask

  // The chain script, first bit for bit with the fixed-point rules, which
  // also proves the records line up, then against the double-precision chain
  function automatic void measure(input longint clear);
    string arguments;
    int status;
    arguments = $sformatf("%s %s --config %s --clear %0d --offset %0d", file_name("codes"),
                          file_name("hits"), file_name("config"), clear, first_count);
    status = $system({"python3 ", script, " --exact ", arguments});
    if (status != 0) begin
      u_bench.error($sformatf("hits not bit-exact to the fixed-point chain (status %0d)", status));
    end
    status = $system({"python3 ", script, " ", arguments});
    if (status != 0) begin
      u_bench.error($sformatf("target 1 missed against the double-precision chain (status %0d)",
                              status));
    end
  endfunction

  task automatic run();
    longint clear;
    seed = test_seed();
    if (!$value$plusargs("accuracy_script=%s", script)) begin
      $display("FAIL tb_kgl_top_accuracy: no +accuracy_script");
      $fatal(1);
    end
    u_bench.setup(seed, CYCLE_LIMIT);
    u_bench.reset_chip(4);
    u_bench.wait_release();

    // The measured block alone, from before its enable, so the codes hold its clear
    codes_file = $fopen(file_name("codes"), "w");
    hit_record_file = $fopen(file_name("hits"), "w");
    $fdisplay(codes_file, "# tb_kgl_top preset=iso_sweep seed=%0d blocks=1 width=%0d", seed,
              SAMPLE_WIDTH);
    $fdisplay(codes_file, "# pedestal %0d %0d %0d %0d",
              kgl_wg_pedestal(u_bench.quiet_generator, CHANNELS * MEASURED),
              kgl_wg_pedestal(u_bench.quiet_generator, CHANNELS * MEASURED + 1),
              kgl_wg_pedestal(u_bench.quiet_generator, CHANNELS * MEASURED + 2),
              kgl_wg_pedestal(u_bench.quiet_generator, CHANNELS * MEASURED + 3));
    $fdisplay(hit_record_file, "# block channel instant time energy");
    void'(kgl_seq_set("mask", 1 << MEASURED));
    u_bench.run_sequence("coinc");
    record_codes();
    u_bench.run_sequence("blocks");
    u_bench.wait_cycles(SETTLE_CYCLES);
    u_bench.link.set_profile(LINK_10G);
    u_bench.run_sequence("run");
    u_bench.start_traffic("iso_sweep", "", seed);
    u_bench.run_instants(SWEEP_INSTANTS);
    u_bench.stop_traffic();
    u_bench.drain_and_check();
    recording = 1'b0;
    u_bench.wait_cycles(8);
    $fclose(codes_file);
    $fclose(hit_record_file);
    hit_record_file = 0;
    write_config(file_name("config"));
    u_bench.reconcile_singles(1 << MEASURED);
    u_bench.check_identity(1'b0);

    // Every hit of the run came after one clear, whose instant the model gives
    clear = hit_record_clear[MEASURED] - first_count;
    $display("accuracy: %0d instants recorded from count %0d, clear at row %0d, %0d singles", rows,
             first_count, clear, u_bench.counter_of(MEASURED, "accepted"));
    if (hit_record_clear[MEASURED] < 0 || clear < 0 || clear >= rows ||
        u_bench.counter_of(MEASURED, "accepted") == 0) begin
      u_bench.error("no hit was recorded after a clear inside the codes");
    end else begin
      measure(clear);
    end
    u_bench.finish("tb_kgl_top_accuracy");
  endtask
end

task automatic kgl_top_accuracy_body();
  kgl_top_accuracy.run();
endtask
