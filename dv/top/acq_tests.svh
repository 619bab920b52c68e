  // acquisition path through the top
  localparam logic [39:0] AcqRingBase = 40'h00_8000_0000;
  localparam int unsigned AcqRingSize = 64;
  localparam real AcqRatePerHz = 2097.152;
  localparam real SnapOutputCentre = 0.5 * 1023.0 / 128.0 - 0.5;

  typedef hwk_model_acq_pkg::hwk_model_snap snap_model_t;
  typedef hwk_model_acq_pkg::hwk_model_acq acq_model_t;
  typedef hwk_model_acq_pkg::acq_result_t acq_result_t;
  typedef hwk_model_acq_pkg::acq_record_t acq_record_t;

  bind hwk_sp_top hwk_env_stream_mon u_env_stream_mon (.*);

  snap_model_t snap_model;
  acq_model_t  acq_model;
  int          acq_records_read = 0;

  // sample index 0 from the pairs the sample port presents
  task automatic align_pairs();
    mon_pair_index.delete();
    mon_pairs.delete();
    mon_keep_pairs = 1'b1;
    while (mon_pairs.size() < 64) @(posedge clk_core);
    mon_keep_pairs = 1'b0;
    for (longint offset = 0; offset + mon_pair_index[63] < longint'(gen.hist_l1.size()); offset++)
    begin
      bit match;
      match = 1'b1;
      for (int k = 0; k < 64 && match; k++) begin
        longint index;
        index = offset + mon_pair_index[k];
        if ({gen.hist_l1[index], gen.hist_l2[index]} != mon_pairs[k]) match = 1'b0;
      end
      if (match) begin
        sample_offset = offset;
        break;
      end
    end
    if (sample_offset < 0) fail_now("the sample stream matches no front-end samples");
    $display("[%0t] sample index 0 is front-end sample %0d", $time, sample_offset);
  endtask

  function automatic int if_rate_l1();
    return int'(longint'(IfL1Hz / SampleRateHz * 4294967296.0 + 0.5));
  endfunction

  task automatic snap_command(longint unsigned block, bit l1, bit l2, logic [1:0] want,
                              string what);
    expect_write(RegSnapStartLo, block[31:0], RespOkay, {what, ", start block"});
    expect_write(RegSnapStartHi, {6'd0, l2, l1, block[55:32]}, want, what);
  endtask

  task automatic wait_snap_valid(longint limit);
    logic [31:0] status;
    longint waited;
    waited = 0;
    step_name = "waiting for the snapshot";
    do begin
      wait_cycles(20000);
      waited += 20000;
      host.read_value(RegSnapStatus, status);
    end while (!status[0] && waited < limit);
    if (!status[0]) note_error($sformatf("snapshot not valid after %0d cycles", waited));
  endtask

  // model snapshot of band L1 from the front-end history
  task automatic model_snapshot(longint unsigned start, int shift);
    longint first;
    first = sample_offset + longint'(start);
    while (longint'(gen.hist_l1.size()) < first + hwk_model_acq_pkg::SnapInputs) begin
      wait_cycles(1000);
    end
    snap_model.capture(gen.hist_l1, first, if_rate_l1(), shift);
    acq_model.snapshot = snap_model.words;
  endtask

  task automatic acq_ring_enable();
    expect_write(RegAcqBaseLo, AcqRingBase[31:0], RespOkay, "ACQ_BASE_LO");
    expect_write(RegAcqBaseHi, 32'(AcqRingBase[39:32]), RespOkay, "ACQ_BASE_HI");
    expect_write(RegAcqSize, AcqRingSize, RespOkay, "ACQ_SIZE");
    expect_write(RegAcqCtrl, 32'd1, RespOkay, "ACQ_CTRL enable");
  endtask

  task automatic acq_request(logic [31:0] prns, int bin_count, int length, int centre, int step,
                             logic [31:0] sched, int shift);
    expect_write(RegAcqMode, 32'd0, RespOkay, "ACQ_MODE");
    expect_write(RegAcqPrns, prns, RespOkay, "ACQ_PRNS");
    expect_write(RegAcqCentre, centre, RespOkay, "ACQ_CENTRE");
    expect_write(RegAcqStep, step, RespOkay, "ACQ_STEP");
    expect_write(RegAcqBins, bin_count, RespOkay, "ACQ_BINS");
    expect_write(RegAcqLength, length, RespOkay, "ACQ_LENGTH");
    expect_write(RegAcqSched, sched, RespOkay, "ACQ_SCHED");
    expect_write(RegAcqShift, shift, RespOkay, "ACQ_SHIFT");
    acq_model.band = 1'b0;
    acq_model.code = 1'b0;
    acq_model.bin_count = bin_count;
    acq_model.length = length;
    acq_model.centre = centre;
    acq_model.step = step;
    acq_model.sched_fwd = sched[10:0];
    acq_model.sched_inv = sched[26:16];
    acq_model.product_shift = shift;
  endtask

  // records of the acquisition ring in the order they were written
  function automatic int ring_records();
    int count;
    count = 0;
    foreach (u_mem.completed[k]) if (u_mem.completed[k].id == 4'd1) count++;
    return count;
  endfunction

  function automatic void ring_record(int index, output acq_record_t words);
    int count;
    count = 0;
    foreach (u_mem.completed[k]) begin
      if (u_mem.completed[k].id != 4'd1) continue;
      if (count == index) begin
        for (int w = 0; w < 8; w++) words[w] = u_mem.completed[k].data[w];
        if (u_mem.completed[k].addr != AcqRingBase + 40'(64 * (index % AcqRingSize))) begin
          note_error($sformatf("acquisition record %0d written at %h", index,
                               u_mem.completed[k].addr));
        end
        return;
      end
      count++;
    end
  endfunction

  task automatic wait_search_done(longint limit, output longint cycles);
    logic [31:0] status;
    longint start;
    start = cycle;
    step_name = "waiting for the search";
    do begin
      wait_cycles(2000);
      host.read_value(RegAcqStatus, status);
    end while (status[0] && cycle - start < limit);
    cycles = cycle - start;
    if (status[0]) note_error($sformatf("search still busy after %0d cycles", cycles));
  endtask

  function automatic string record_text(acq_record_t words);
    string text;
    text = "";
    for (int w = 0; w < 8; w++) text = {text, $sformatf(" %h", words[w])};
    return text;
  endfunction

  // compare the next records of the ring with the model, PRN by PRN
  task automatic check_records(logic [31:0] prns, int unsigned count, longint unsigned start,
                               ref acq_result_t results[$]);
    int expected;
    int waited;
    expected = $countones(prns);
    waited = 0;
    while (ring_records() < acq_records_read + expected && waited < 200) begin
      wait_cycles(500);
      waited++;
    end
    if (ring_records() != acq_records_read + expected) begin
      note_error($sformatf("%0d acquisition records in the ring, expected %0d", ring_records(),
                           acq_records_read + expected));
    end
    results.delete();
    for (int prn = 1; prn <= 32; prn++) begin
      acq_result_t result;
      acq_record_t want;
      acq_record_t seen;
      if (!prns[prn-1]) continue;
      acq_model.search_prn(prn, result);
      results.push_back(result);
      acq_model.pack(result, count, start, want);
      if (acq_records_read >= ring_records()) continue;
      ring_record(acq_records_read, seen);
      acq_records_read++;
      $display("PRN %2d bin %2d lag %4d peak %0d second %0d noise %0d T_ref %0d sat %b%b%b",
               prn, result.bin, result.lag, result.peak, result.second, result.noise,
               result.reference, result.fft_sat, result.prod_sat, result.acc_sat);
      $display("  bin peaks %p", acq_model.bin_peak);
      if (seen != want) begin
        note_error($sformatf("PRN %0d record differs:\n  expected%s\n  seen    %s", prn,
                             record_text(want), record_text(seen)));
      end
    end
  endtask

  // the newest record through the register view
  task automatic check_result_view(acq_record_t want);
    for (int k = 0; k < 16; k++) begin
      expect_read(RegAcqResult + 16'(4 * k), '1, want[k/2][32*(k%2)+:32], RespOkay,
                  $sformatf("ACQ_RESULT word %0d", k));
    end
  endtask

  // code delay in samples at which a satellite should peak
  function automatic real true_lag(hwk_env_sat sat, longint unsigned start);
    real t;
    real position;
    real lag;
    t = (real'(sample_offset + longint'(start)) + 0.5 * 1023.0 / 128.0 - 0.5) / SampleRateHz;
    position = sat.code_phase_chips + ChipRateHz * t + sat.doppler_hz * t / L1CyclesPerChip;
    lag = 0.5 - position * 2048.0 / 1023.0;
    lag = lag - 2048.0 * $floor(lag / 2048.0);
    return lag;
  endfunction

  function automatic int circular_distance(real a, real b);
    real d;
    d = a - b;
    d = d - 2048.0 * $floor(d / 2048.0);
    if (d > 1024.0) d = 2048.0 - d;
    return int'($ceil(d));
  endfunction

  // capture, search and compare every record with the model
  task automatic test_acq_search();
    int          prn_list[$] = '{3, 11, 22};
    real         doppler_list[$] = '{-1000.0, 500.0, 1000.0};
    hwk_env_sat  sats[$];
    logic [31:0] prns;
    int          bin_count;
    int          length;
    int          shift;
    int          snap_shift;
    real         cn0;
    bit          budget;
    bit          fade;
    bit          epoch;
    longint unsigned block;
    longint unsigned start;
    longint      cycles;
    logic [31:0] value;
    acq_result_t results[$];
    acq_record_t last;

    needs_dumps = 1'b0;
    if (!$value$plusargs("prns=%h", prns)) prns = 32'h0020_0C44;
    if (!$value$plusargs("bins=%d", bin_count)) bin_count = 5;
    if (!$value$plusargs("length=%d", length)) length = 10;
    if (!$value$plusargs("kp=%d", shift)) shift = 7;
    if (!$value$plusargs("snap_shift=%d", snap_shift)) snap_shift = 8;
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 40.0;
    budget = $test$plusargs("budget");
    fade = $test$plusargs("fade");
    epoch = $test$plusargs("epoch");

    foreach (prn_list[k]) begin
      hwk_env_sat sat;
      sat = new();
      sat.prn = prn_list[k];
      sat.doppler_hz = doppler_list[k];
      sat.code_phase_chips = 1023.0 * rng.uniform();
      sat.carrier_phase_cycles = rng.uniform();
      sat.cn0_dbhz = cn0;
      gen.add(sat);
      sats.push_back(sat);
    end

    // a strong first satellite faded in its second millisecond moves the block exponents
    if (fade) begin
      sats[0].cn0_dbhz = 75.0;
      sats[0].code_phase_chips = 100.0;
    end

    snap_model = new();
    acq_model = new();
    u_rf.set_ratio(4.0);
    reset_all();
    align_pairs();

    expect_write(RegSnapL1IfRate, if_rate_l1(), RespOkay, "SNAP_L1_IF_RATE");
    expect_write(RegSnapShift, snap_shift, RespOkay, "SNAP_SHIFT");
    acq_ring_enable();
    expect_write(RegIrqEnable, 32'h0000_0200, RespOkay, "IRQ_ENABLE");

    host.read_sample_index(start);
    block = start / 256 + 16;
    start = 256 * block;
    if (fade) begin
      sats[0].add_fade(sample_offset + longint'(start) + 16368, sample_offset + longint'(start)
                       + 2 * 16368 - 1, 40.0);
    end
    if (epoch) enable_epochs(longint'(start), 163680);
    snap_command(block, 1'b1, 1'b0, RespOkay, "capture L1");
    expect_read(RegSnapL1StartLo, '1, start[31:0], RespOkay, "SNAP_L1_START_LO");
    expect_read(RegSnapL1StartHi, '1, start[63:32], RespOkay, "SNAP_L1_START_HI");
    wait_snap_valid(2_000_000);
    expect_read(RegSnapStatus, 32'h377, 32'h1, RespOkay, "SNAP_STATUS after the capture");
    model_snapshot(start, snap_shift);
    if (epoch) begin
      longint unsigned now;
      host.read_value(RegEpochCount, value);
      host.read_sample_index(now);
      if (value == 0 || longint'(value) > longint'((now - start) / 163680) + 1) begin
        note_error($sformatf("EPOCH_COUNT %0d at sample %0d with epochs from %0d", value, now,
                             start));
      end
    end

    acq_request(prns, bin_count, length, 0, 1048576, 32'h07FF_07FF, shift);
    expect_write(RegAcqStart, 32'd1, RespOkay, "ACQ_START");
    wait_search_done(budget ? 12_000_000 : 2_000_000, cycles);
    check_records(prns, 1, start, results);

    // register view, count, cycles and interrupt
    expect_read(RegAcqCount, '1, 32'd1, RespOkay, "ACQ_COUNT");
    host.read_value(RegAcqCycles, value);
    $display("search of %0d PRNs, %0d bins, %0d ms: ACQ_CYCLES %0d, polled %0d cycles",
             $countones(prns), bin_count, length, value, cycles);
    if (budget && value > 8_000_000) begin
      note_error($sformatf("full search took %0d cycles, budget 8000000", value));
    end
    if (value == 0 || longint'(value) > cycles) begin
      note_error($sformatf("ACQ_CYCLES %0d outside the polled %0d cycles", value, cycles));
    end
    acq_model.pack(results[$], 1, start, last);
    check_result_view(last);
    expect_read(RegIrqStatus, 32'h0000_0200, 32'h0000_0200, RespOkay, "IrqAcqDone");
    if (irq !== 1'b1) note_error("irq_o low after the search with IrqAcqDone enabled");

    // the true cell wins
    foreach (sats[k]) begin
      int want_bin;
      real lag;
      if (!prns[sats[k].prn-1]) continue;
      want_bin = int'($floor(sats[k].doppler_hz * AcqRatePerHz / 1048576.0 + 0.5)) + bin_count / 2;
      lag = true_lag(sats[k], start);
      foreach (results[r]) begin
        if (results[r].prn != sats[k].prn) continue;
        if (results[r].bin != want_bin || circular_distance(real'(results[r].lag), lag) > 2) begin
          note_error($sformatf("PRN %0d: model found bin %0d lag %0d, signal at bin %0d lag %.1f",
                               sats[k].prn, results[r].bin, results[r].lag, want_bin, lag));
        end
      end
    end

    // the fade must give frames of different exponent
    if (fade) begin
      int low;
      int high;
      low = 99;
      high = -99;
      foreach (acq_model.frame_total[k]) begin
        low = (acq_model.frame_total[k] < low) ? acq_model.frame_total[k] : low;
        high = (acq_model.frame_total[k] > high) ? acq_model.frame_total[k] : high;
      end
      $display("total exponents of the last PRN from %0d to %0d", low, high);
      if (low == high) note_error("every frame of the faded search has one total exponent");
    end
  endtask

  // refusals of the request, start, capture and release
  task automatic test_acq_rules();
    logic [15:0] unlisted[$] = '{16'h1184, 16'h1700, 16'h1180, 16'h11FC, 16'h1800, 16'h1FFC};
    longint unsigned block;
    longint unsigned start;
    longint      cycles;
    acq_result_t results[$];
    hwk_env_sat  sat;

    needs_dumps = 1'b0;
    sat = new();
    sat.prn = 5;
    sat.doppler_hz = 0.0;
    sat.code_phase_chips = 300.0;
    sat.cn0_dbhz = 45.0;
    gen.add(sat);
    snap_model = new();
    acq_model = new();
    u_rf.set_ratio(4.0);
    reset_all();
    align_pairs();

    // reset values
    expect_read(RegAcqStep, '1, 32'd1048576, RespOkay, "ACQ_STEP reset");
    expect_read(RegAcqBins, '1, 32'd21, RespOkay, "ACQ_BINS reset");
    expect_read(RegAcqLength, '1, 32'd10, RespOkay, "ACQ_LENGTH reset");
    expect_read(RegAcqSched, '1, 32'h07AA_02AB, RespOkay, "ACQ_SCHED reset");
    expect_read(RegAcqShift, '1, 32'd16, RespOkay, "ACQ_SHIFT reset");
    expect_read(RegAcqStatus, '1, 32'd0, RespOkay, "ACQ_STATUS reset");

    // fields out of range
    expect_write(RegAcqBins, 32'd0, RespSlverr, "ACQ_BINS 0");
    expect_write(RegAcqBins, 32'd64, RespSlverr, "ACQ_BINS 64");
    expect_write(RegAcqLength, 32'd0, RespSlverr, "ACQ_LENGTH 0");
    expect_write(RegAcqLength, 32'd21, RespSlverr, "ACQ_LENGTH 21");
    expect_write(RegAcqMode, 32'd4, RespSlverr, "ACQ_MODE bit 2");
    expect_write(RegAcqSched, 32'h0000_0800, RespSlverr, "ACQ_SCHED bit 11");
    expect_write(RegAcqShift, 32'd32, RespSlverr, "ACQ_SHIFT 32");
    expect_write(RegAcqStatus, 32'd1, RespSlverr, "ACQ_STATUS write");
    expect_write(RegAcqCount, 32'd1, RespSlverr, "ACQ_COUNT write");
    expect_read(RegAcqBins, '1, 32'd21, RespOkay, "ACQ_BINS after refusals");
    expect_read(RegAcqLength, '1, 32'd10, RespOkay, "ACQ_LENGTH after refusals");
    expect_read(RegAcqMode, '1, 32'd0, RespOkay, "ACQ_MODE after refusals");
    expect_read(RegAcqShift, '1, 32'd16, RespOkay, "ACQ_SHIFT after refusals");
    expect_read(RegAcqSched, '1, 32'h07AA_02AB, RespOkay, "ACQ_SCHED after refusals");
    expect_read(RegAcqStart, '1, 32'd0, RespOkay, "ACQ_START reads zero");

    // unlisted addresses of the controller range
    foreach (unlisted[k]) begin
      expect_read(unlisted[k], '1, 32'd0, RespSlverr, "unlisted acquisition read");
      expect_write(unlisted[k], 32'd1, RespSlverr, "unlisted acquisition write");
    end
    expect_write(RegAcqStart, 32'd0, RespOkay, "ACQ_START 0");

    // start without a snapshot
    expect_write(RegAcqPrns, 32'h10, RespOkay, "ACQ_PRNS");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START without a snapshot");
    expect_read(RegAcqStatus, 32'h1, 32'd0, RespOkay, "ACQ_STATUS after a refused start");

    // capture refusals before a snapshot is held
    expect_write(RegSnapL1IfRate, if_rate_l1(), RespOkay, "SNAP_L1_IF_RATE");
    expect_write(RegSnapShift, 32'd8, RespOkay, "SNAP_SHIFT");
    host.read_sample_index(start);
    block = start / 256 + 16;
    snap_command(block, 1'b0, 1'b0, RespSlverr, "capture with no band");
    expect_read(RegSnapStatus, 32'h100, 32'h100, RespOkay, "capture refused bit");
    expect_write(RegSnapStatus, 32'h100, RespOkay, "clear the capture refused bit");
    expect_read(RegSnapStatus, 32'h377, 32'h0, RespOkay, "SNAP_STATUS cleared");
    snap_command(start / 256, 1'b1, 1'b0, RespSlverr, "capture of a block that has begun");
    expect_write(RegSnapStatus, 32'h100, RespOkay, "clear the capture refused bit");
    expect_write(RegSnapRelease, 32'd1, RespOkay, "release with nothing held");

    // capture, then refusals while it is held
    start = 256 * block;
    snap_command(block, 1'b1, 1'b0, RespOkay, "capture L1");
    expect_read(RegSnapStatus, 32'h3, 32'h2, RespOkay, "L1 capturing");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START while capturing");
    snap_command(block + 1000, 1'b1, 1'b0, RespSlverr, "second capture while capturing");
    wait_snap_valid(2_000_000);
    snap_command(block + 20000, 1'b1, 1'b0, RespSlverr, "capture while held");
    expect_write(RegSnapStatus, 32'h100, RespOkay, "clear the capture refused bit");
    model_snapshot(start, 8);

    expect_write(RegAcqPrns, 32'd0, RespOkay, "ACQ_PRNS zero");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START with no PRN");
    expect_write(RegAcqPrns, 32'h10, RespOkay, "ACQ_PRNS");
    expect_write(RegAcqMode, 32'd2, RespOkay, "ACQ_MODE CM");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START for CM");
    expect_write(RegAcqMode, 32'd1, RespOkay, "ACQ_MODE L2");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START for L2");
    expect_read(RegAcqCount, '1, 32'd0, RespOkay, "ACQ_COUNT after refused starts");

    // refusals while a search runs
    acq_ring_enable();
    acq_request(32'h10, 3, 2, 0, 1048576, 32'h07FF_07FF, 5);
    expect_write(RegAcqStart, 32'd1, RespOkay, "ACQ_START");
    expect_read(RegAcqStatus, 32'h3F01, 32'h0501, RespOkay, "ACQ_STATUS after the start");
    expect_write(RegAcqBins, 32'd4, RespSlverr, "ACQ_BINS while running");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START while running");
    expect_write(RegSnapRelease, 32'd1, RespSlverr, "release while running");
    expect_read(RegSnapStatus, 32'h200, 32'h200, RespOkay, "release refused bit");
    snap_command(block + 20000, 1'b1, 1'b0, RespSlverr, "capture while running");
    wait_cycles(2000);
    expect_read(RegAcqStatus, 32'h3F01, 32'h0501, RespOkay, "ACQ_STATUS busy on PRN 5");
    wait_search_done(1_000_000, cycles);
    expect_read(RegAcqBins, '1, 32'd3, RespOkay, "ACQ_BINS kept");
    check_records(32'h10, 1, start, results);

    // release, and a start after it
    expect_write(RegSnapRelease, 32'd1, RespOkay, "release");
    expect_write(RegSnapStatus, 32'h300, RespOkay, "clear the refusal bits");
    expect_read(RegSnapStatus, '1, 32'h0, RespOkay, "SNAP_STATUS after the release");
    expect_read(RegSnapL1StartLo, '1, 32'h0, RespOkay, "SNAP_L1_START_LO after the release");
    expect_write(RegSnapRelease, 32'd1, RespOkay, "second release");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START after the release");
  endtask

  // sample reset during a capture, and the first access after each reset
  task automatic test_acq_resets();
    longint unsigned block;
    longint unsigned start;

    needs_dumps = 1'b0;
    snap_model = new();
    acq_model = new();
    u_rf.set_ratio(4.0);
    reset_all();

    expect_write(RegSnapL1IfRate, if_rate_l1(), RespOkay, "SNAP_L1_IF_RATE");
    host.read_sample_index(start);
    block = start / 256 + 8;
    snap_command(block, 1'b1, 1'b0, RespOkay, "capture L1");
    wait_cycles(200_000);

    step_name = "sample reset";
    rst_sample_n = 1'b0;
    wait_cycles(3000);
    @(negedge clk_core);
    rst_sample_n = 1'b1;
    expect_read(RegSnapStatus, 32'h7, 32'h6, RespOkay, "first access after the sample reset");
    wait_snap_valid(2_500_000);
    expect_read(RegSnapStatus, 32'h7, 32'h5, RespOkay, "L1 valid and invalid");
    expect_write(RegAcqPrns, 32'h1, RespOkay, "ACQ_PRNS");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START on an invalid snapshot");
    expect_write(RegSnapRelease, 32'd1, RespOkay, "release");
    expect_read(RegSnapStatus, 32'h7, 32'h0, RespOkay, "invalid bit cleared by the release");

    // core reset with a snapshot held
    host.read_sample_index(start);
    block = start / 256 + 8;
    snap_command(block, 1'b1, 1'b0, RespOkay, "capture L1 before the core reset");
    wait_cycles(20_000);
    step_name = "core reset";
    rst_core_n = 1'b0;
    wait_cycles(50);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    expect_read(RegAcqBins, '1, 32'd21, RespOkay, "first access after the core reset");
    expect_read(RegSnapStatus, '1, 32'd0, RespOkay, "SNAP_STATUS after the core reset");
    expect_read(RegAcqStep, '1, 32'd1048576, RespOkay, "ACQ_STEP after the core reset");
    snap_command(8, 1'b1, 1'b0, RespOkay, "capture after the core reset");
  endtask

  // CM searches
  typedef hwk_model_acq_pkg::hwk_model_acq_cm cm_model_t;

  localparam int unsigned CmPositions = hwk_model_acq_pkg::CmPositions;
  localparam int unsigned SnapShiftL1 = 8;
  localparam int unsigned SnapShiftL2 = 8;

  snap_model_t snap_l2_model;
  cm_model_t   cm_model;
  int          acq_searches = 0;

  function automatic int if_rate_l2();
    return int'(longint'(IfL2Hz / SampleRateHz * 4294967296.0 + 0.5));
  endfunction

  // L2 code position at snapshot sample 0, in samples of the CM period at 2.048 Msps
  function automatic real truth_cm_position(hwk_env_sat item, longint unsigned start);
    real t;
    real composite;
    real position;
    t = (real'(sample_offset + longint'(start)) + SnapOutputCentre) / SampleRateHz;
    composite = item.code_phase_chips + ChipRateHz * t + item.doppler_hz * t / L2CyclesPerChip;
    position = composite * 2048.0 / 1023.0;
    return position - real'(CmPositions) * $floor(position / real'(CmPositions));
  endfunction

  function automatic real cm_distance(real a, real b);
    real d;
    d = a - b;
    d = d - real'(CmPositions) * $floor(d / real'(CmPositions));
    if (d > real'(CmPositions) / 2.0) d = real'(CmPositions) - d;
    return d;
  endfunction

  // both snapshot bands from the front-end history
  task automatic model_both_bands(longint unsigned start);
    longint first;
    first = sample_offset + longint'(start);
    while (longint'(gen.hist_l2.size()) < first + hwk_model_acq_pkg::SnapInputs) begin
      wait_cycles(1000);
    end
    snap_model.capture(gen.hist_l1, first, if_rate_l1(), SnapShiftL1);
    acq_model.snapshot = snap_model.words;
    snap_l2_model.capture(gen.hist_l2, first, if_rate_l2(), SnapShiftL2);
    cm_model.snapshot = snap_l2_model.words;
  endtask

  task automatic snapshot_setup();
    expect_write(RegSnapL1IfRate, if_rate_l1(), RespOkay, "SNAP_L1_IF_RATE");
    expect_write(RegSnapL2IfRate, if_rate_l2(), RespOkay, "SNAP_L2_IF_RATE");
    expect_write(RegSnapShift, (32'(SnapShiftL2) << 8) | 32'(SnapShiftL1), RespOkay,
                 "SNAP_SHIFT");
    acq_ring_enable();
  endtask

  task automatic cm_request(int prn, logic [26:0] state, int bin_count, int length, int centre,
                            int step, int width_exp, int window_chip, bit source_l1,
                            int source_chan);
    expect_write(RegAcqMode, 32'd3, RespOkay, "ACQ_MODE CM on L2");
    expect_write(RegAcqPrns, 32'd1 << (prn - 1), RespOkay, "ACQ_PRNS");
    expect_write(RegAcqCentre, centre, RespOkay, "ACQ_CENTRE");
    expect_write(RegAcqStep, step, RespOkay, "ACQ_STEP");
    expect_write(RegAcqBins, bin_count, RespOkay, "ACQ_BINS");
    expect_write(RegAcqLength, length, RespOkay, "ACQ_LENGTH");
    expect_write(RegAcqSched, 32'h07FF_07FF, RespOkay, "ACQ_SCHED");
    expect_write(RegAcqShift, 32'd7, RespOkay, "ACQ_SHIFT");
    expect_write(RegAcqCmWindow, (32'(width_exp) << 16) | 32'(window_chip), RespOkay,
                 "ACQ_CM_WINDOW");
    expect_write(RegAcqCmSource, (32'(source_chan) << 8) | 32'(source_l1), RespOkay,
                 "ACQ_CM_SOURCE");
    expect_write(RegAcqCmState, 32'(state), RespOkay, "ACQ_CM_STATE");
    cm_model.cm_state = state;
    cm_model.bin_count = bin_count;
    cm_model.length = length;
    cm_model.centre = centre;
    cm_model.step = step;
    cm_model.sched_fwd = 11'h7FF;
    cm_model.sched_inv = 11'h7FF;
    cm_model.product_shift = 7;
    cm_model.width_exp = width_exp;
    cm_model.status = 0;
    cm_model.source_l1 = source_l1;
    cm_model.source_chan = source_l1 ? source_chan : 0;
    if (!source_l1) cm_model.host_window(window_chip);
  endtask

  // next CM record against the model
  task automatic check_cm_record(int prn, longint unsigned start, output acq_result_t result);
    acq_record_t want;
    acq_record_t seen;
    int waited;
    acq_searches++;
    cm_model.search_cm(prn, result);
    cm_model.pack_cm(result, acq_searches, start, want);
    waited = 0;
    while (ring_records() < acq_records_read + 1 && waited < 200) begin
      wait_cycles(500);
      waited++;
    end
    if (ring_records() != acq_records_read + 1) begin
      note_error($sformatf("%0d acquisition records in the ring, expected %0d", ring_records(),
                           acq_records_read + 1));
      return;
    end
    ring_record(acq_records_read, seen);
    acq_records_read++;
    $display("CM PRN %0d status %0d: bin %0d lag %0d position %0d peak %0d second %0d noise %0d",
             prn, cm_model.status, result.bin, result.lag, cm_model.position_of(int'(result.lag)),
             result.peak, result.second, result.noise);
    if (seen != want) begin
      note_error($sformatf("CM record of PRN %0d differs:\n  expected%s\n  seen    %s", prn,
                           record_text(want), record_text(seen)));
    end
    check_result_view(want);
  endtask

  // L2 satellite with random CM and CL states
  function automatic hwk_env_sat l2_satellite(int prn, real cn0);
    hwk_env_sat item;
    item = new();
    item.l2 = 1'b1;
    item.prn = prn;
    item.doppler_hz = real'(rng.range(-2300, 2300));
    item.code_phase_chips = real'(rng.below(2 * CmLength * 64)) / 64.0;
    item.carrier_phase_cycles = rng.uniform();
    item.cn0_dbhz = cn0;
    item.cm_reset = 27'(rng.next32() | 1);
    item.cl_reset = 27'(rng.next32() | 2);
    return item;
  endfunction

  function automatic void check_cm_truth(hwk_env_sat item, longint unsigned start,
                                         acq_result_t result);
    real truth;
    int  found;
    truth = truth_cm_position(item, start);
    found = cm_model.position_of(int'(result.lag));
    $display("CM code position %0d, signal at %0.1f", found, truth);
    if (cm_distance(real'(found), truth) > 2.0) begin
      note_error($sformatf("PRN %0d CM peak at position %0d, signal at %0.1f", item.prn, found,
                           truth));
    end
  endfunction

  typedef struct {
    logic [31:0] prns;
    int          bin_count;
    int          centre;
    int          step;
    int          shift;
  } acq_case_t;

  // searches of one millisecond or one segment over several bins, in turn on one capture
  task automatic test_acq_length_one();
    acq_case_t   cases[$] = '{
        '{prns: 32'h0000_0001, bin_count: 2, centre: 1048576, step: 1048576, shift: 7},
        '{prns: 32'h0000_0081, bin_count: 3, centre: 0, step: 1048576, shift: 7},
        '{prns: 32'h0000_0080, bin_count: 4, centre: 0, step: 1048576, shift: 7},
        '{prns: 32'h0008_0080, bin_count: 5, centre: 0, step: 1048576, shift: 7},
        '{prns: 32'h0008_0001, bin_count: 6, centre: 0, step: 1048576, shift: 6},
        '{prns: 32'h0008_0000, bin_count: 2, centre: -1048576, step: 1048576, shift: 7}};
    int          ca_prns[$] = '{1, 20};
    real         ca_dopplers[$] = '{500.0, -500.0};
    real         ca_cn0s[$] = '{50.0, 47.0};
    int          cm_bins[$] = '{3, 2, 4, 2, 2};
    int          cm_signal_bins[$] = '{2, -1, 1, 1, -1};
    int          cm_widths[$] = '{10, 10, 9, 8, 7};
    hwk_env_sat  sats[$];
    hwk_env_sat  l2_sat;
    longint unsigned block;
    longint unsigned start;
    longint      cycles;
    logic [31:0] value;
    int          waited;
    int          centre;
    int          want_bin;
    acq_result_t results[$];
    acq_result_t result;
    acq_record_t last;

    needs_dumps = 1'b0;
    foreach (ca_prns[k]) begin
      hwk_env_sat sat;
      sat = new();
      sat.prn = ca_prns[k];
      sat.doppler_hz = ca_dopplers[k];
      sat.code_phase_chips = 1023.0 * rng.uniform();
      sat.carrier_phase_cycles = rng.uniform();
      sat.cn0_dbhz = ca_cn0s[k];
      gen.add(sat);
      sats.push_back(sat);
    end
    l2_sat = l2_satellite(5, 50.0);
    gen.add(l2_sat);
    $display("L1 PRN 1 at %0.0f Hz and PRN 20 at %0.0f Hz, L2 PRN %0d at %0.0f Hz", ca_dopplers[0],
             ca_dopplers[1], l2_sat.prn, l2_sat.doppler_hz);

    snap_model = new();
    snap_l2_model = new();
    acq_model = new();
    cm_model = new();
    u_rf.set_ratio(4.0);
    reset_all();
    align_pairs();
    snapshot_setup();

    // capture of both bands
    host.read_sample_index(start);
    block = start / 256 + 16;
    start = 256 * block;
    snap_command(block, 1'b1, 1'b1, RespOkay, "capture L1 and L2");
    step_name = "capturing";
    waited = 0;
    do begin
      wait_cycles(20000);
      waited += 20000;
      host.read_value(RegSnapStatus, value);
    end while ((value[1] || value[5]) && waited < 2_000_000);
    expect_read(RegSnapStatus, 32'h377, 32'h11, RespOkay, "both bands valid");
    model_both_bands(start);

    // C/A searches, each checked in the ring and in the result view
    foreach (cases[n]) begin
      acq_request(cases[n].prns, cases[n].bin_count, 1, cases[n].centre, cases[n].step,
                  32'h07FF_07FF, cases[n].shift);
      expect_write(RegAcqStart, 32'd1, RespOkay, "ACQ_START");
      wait_search_done(500_000, cycles);
      acq_searches++;
      $display("search %0d: PRNs %h, %0d bins from %0d by %0d, 1 ms, %0d cycles", acq_searches,
               cases[n].prns, cases[n].bin_count, acq_model.bin_rate(0), cases[n].step, cycles);
      check_records(cases[n].prns, acq_searches, start, results);
      acq_model.pack(results[$], acq_searches, start, last);
      check_result_view(last);

      // the true cell wins, away from bin 0
      foreach (sats[k]) begin
        real lag;
        if (!cases[n].prns[sats[k].prn-1]) continue;
        want_bin = int'($floor((sats[k].doppler_hz * AcqRatePerHz - real'(cases[n].centre))
                               / real'(cases[n].step) + 0.5)) + cases[n].bin_count / 2;
        lag = true_lag(sats[k], start);
        foreach (results[r]) begin
          if (results[r].prn != sats[k].prn) continue;
          if (want_bin == 0 || results[r].bin != want_bin
              || circular_distance(real'(results[r].lag), lag) > 2) begin
            note_error($sformatf("PRN %0d: model found bin %0d lag %0d, signal at bin %0d lag %.1f",
                                 sats[k].prn, results[r].bin, results[r].lag, want_bin, lag));
          end
        end
      end
    end

    // CM searches on the signal and on windows of noise alone
    foreach (cm_bins[n]) begin
      int chip;
      chip = int'($floor(truth_cm_position(l2_sat, start) * 1023.0 / 4096.0))
          - (1 << cm_widths[n]) / 16;
      if (cm_signal_bins[n] < 0) chip += CmLength / 2;
      chip = (chip + CmLength) % CmLength;
      centre = int'(l2_sat.doppler_hz * AcqRatePerHz);
      if (cm_signal_bins[n] >= 0) centre -= (cm_signal_bins[n] - cm_bins[n] / 2) * 2097152;
      cm_request(l2_sat.prn, l2_sat.cm_reset, cm_bins[n], 1, centre, 2097152, cm_widths[n], chip,
                 1'b0, 0);
      expect_write(RegAcqStart, 32'd1, RespOkay, "ACQ_START CM");
      wait_search_done(500_000, cycles);
      check_cm_record(l2_sat.prn, start, result);
      if (cm_signal_bins[n] < 0) continue;
      check_cm_truth(l2_sat, start, result);
      if (result.bin != cm_signal_bins[n]) begin
        note_error($sformatf("CM peak in bin %0d, signal in bin %0d", result.bin,
                             cm_signal_bins[n]));
      end
    end
    expect_read(RegAcqCount, '1, 32'(acq_searches), RespOkay, "ACQ_COUNT");
  endtask
