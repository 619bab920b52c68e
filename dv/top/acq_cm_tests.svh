  // status that the source channel's entry and newest epoch fields give
  function automatic int expected_status(int chan, longint snap_start, output latch_t latch);
    hwk_env_chan_cfg cfg;
    longint          newest;
    epoch_fields_t   fields;
    latch = '0;
    cfg = cfg_for(chan, snap_start >> OffsetW);
    if (cfg == null || cfg.mode == ModeOff) return 1;
    if (model_epoch_latches.exists(key(chan, snap_start))) begin
      latch = model_epoch_latches[key(chan, snap_start)];
    end
    newest = -1;
    foreach (model_fields[index]) begin
      if (index % 64 == longint'(chan) && index / 64 > newest) newest = index / 64;
    end
    if (newest < 0) return 2;
    fields = model_fields[key(chan, newest)];
    $display("ch%0d epoch %0d fields: gen %0d phase lock %0d bit sync %0d, entry gen %0d", chan,
             newest, fields.gen, fields.lock.phase_lock, fields.lock.bit_sync, cfg.gen);
    if (fields.gen != generation_t'(cfg.gen) || !fields.lock.phase_lock) return 2;
    if (!fields.lock.bit_sync) return 3;
    return 0;
  endfunction

  // wait for a completed epoch set, so that no epoch falls during the next starts
  task automatic wait_epoch_done();
    logic [31:0] count;
    logic [31:0] now;
    host.read_value(RegEpochCount, count);
    step_name = "waiting for an epoch set";
    do begin
      wait_cycles(20000);
      collect();
      feed_model(longint'(dut.round) + 1);
      sb.compare();
      host.read_value(RegEpochCount, now);
    end while (now == count);
    wait_cycles(4000);
    collect();
    feed_model(longint'(dut.round) + 1);
  endtask

  // CM search with refusals while it runs
  task automatic run_cm_search(int prn, longint unsigned start, output acq_result_t result);
    longint cycles;
    expect_write(RegAcqStart, 32'd1, RespOkay, "ACQ_START CM");
    expect_write(RegSnapRelease, 32'd1, RespSlverr, "release during the CM search");
    snap_command(longint'(dut.round) + 1000, 1'b0, 1'b1, RespSlverr,
                 "capture during the CM search");
    expect_write(RegSnapStatus, 32'h300, RespOkay, "clear the refusal bits");
    wait_search_done(1_000_000, cycles);
    $display("CM search took %0d cycles", cycles);
    check_cm_record(prn, start, result);
  endtask

  function automatic hwk_env_sat l1_satellite(int prn, real cn0, bit with_bits);
    hwk_env_sat item;
    item = new();
    item.prn = prn;
    item.doppler_hz = real'(rng.range(-3000, 3000));
    item.code_phase_chips = real'(rng.below(1023 * 64)) / 64.0;
    item.carrier_phase_cycles = rng.uniform();
    item.cn0_dbhz = cn0;
    if (with_bits) begin
      item.with_data = 1'b1;
      item.nav_bits = new[2];
      item.nav_bits[0] = 1'b0;
      item.nav_bits[1] = 1'b1;
    end
    return item;
  endfunction

  // an L1 channel started near the truth of a satellite
  function automatic hwk_env_chan_cfg near_truth(int chan, hwk_env_sat item, longint start,
                                                 real carrier_error, real code_error);
    hwk_env_chan_cfg cfg;
    real position;
    position = truth_code(item, 256 * start) + code_error;
    position = position - real'(CaLength) * $floor(position / real'(CaLength));
    cfg = new_ca(chan, start, truth_doppler(item, 256 * start) + carrier_error, position);
    cfg.prn = item.prn;
    cfg.early_spacing = 512;
    cfg.very_early_spacing = 1024;
    cfg.hold = 1'b0;
    cfg.coef_set = 0;
    cfg.set_code_state();
    return cfg;
  endfunction

  // host window and source errors
  task automatic test_acq_cm_checks();
    hwk_env_sat      locked_sat;
    hwk_env_sat      l2_sat;
    int              chans[$];
    hwk_env_chan_cfg locked_cfg;
    hwk_env_chan_cfg held_cfg;
    longint          round;
    longint          start;
    longint unsigned block;
    longint unsigned snap_start;
    int              width_exp;
    int              window_chip;
    int              centre;
    int              want_status[3];
    int              blocks;
    bit              with_lock;
    longint          cycles;
    real             truth;
    logic [31:0]     prns;
    acq_result_t     results[$];
    acq_result_t     result;
    latch_t          latch;
    meas_record_t    last;
    logic [31:0]     value;

    if (!$value$plusargs("blocks=%d", blocks)) blocks = 100;
    with_lock = !$test$plusargs("no_lock");
    locked_sat = l1_satellite(1 + rng.below(32), 50.0, 1'b0);
    gen.add(locked_sat);
    l2_sat = l2_satellite((locked_sat.prn + 4) % 32 + 1, 50.0);
    gen.add(l2_sat);
    while (chans.size() < 3) begin
      int chan;
      chan = int'(rng.below(NumL1Channels));
      if (!(chan inside {chans})) chans.push_back(chan);
    end
    $display("L1 PRN %0d without data on ch%0d, held ch%0d, ch%0d off, L2 PRN %0d", locked_sat.prn,
             chans[0], chans[1], chans[2], l2_sat.prn);

    snap_model = new();
    snap_l2_model = new();
    acq_model = new();
    cm_model = new();
    u_rf.set_ratio(4.0);
    reset_all();
    align_pairs();
    program_tracking(2, 4, 1, 1, 2);
    snapshot_setup();

    // CM request fields
    expect_read(RegAcqCmWindow, '1, 32'h000A_0000, RespOkay, "ACQ_CM_WINDOW reset");
    expect_read(RegAcqCmSource, '1, 32'd0, RespOkay, "ACQ_CM_SOURCE reset");
    expect_read(RegAcqCmState, '1, 32'd0, RespOkay, "ACQ_CM_STATE reset");
    expect_write(RegAcqCmWindow, 32'd10230, RespSlverr, "ACQ_CM_WINDOW chip 10230");
    expect_write(RegAcqCmWindow, 32'h000B_0000, RespSlverr, "ACQ_CM_WINDOW width 11");
    expect_write(RegAcqCmSource, 32'h0000_1401, RespSlverr, "ACQ_CM_SOURCE channel 20");
    expect_write(RegAcqCmSource, 32'h0000_0002, RespSlverr, "ACQ_CM_SOURCE bit 1");
    expect_write(RegAcqCmState, 32'h0800_0000, RespSlverr, "ACQ_CM_STATE bit 27");
    expect_write(RegAcqCmWindow, 32'h0003_27F5, RespOkay, "ACQ_CM_WINDOW chip 10229");
    expect_read(RegAcqCmWindow, '1, 32'h0003_27F5, RespOkay, "ACQ_CM_WINDOW after refusals");
    expect_read(RegAcqCmSource, '1, 32'd0, RespOkay, "ACQ_CM_SOURCE after refusals");
    expect_read(RegAcqCmState, '1, 32'd0, RespOkay, "ACQ_CM_STATE after refusals");

    // a locked channel without bit sync and a held channel on an absent PRN
    current_round(round);
    start = round + 6;
    locked_cfg = near_truth(chans[0], locked_sat, start, 10.0, 0.05);
    held_cfg = new_ca(chans[1], start, 0.0, 100.0);
    held_cfg.prn = (locked_sat.prn + 10) % 32 + 1;
    held_cfg.set_code_state();
    enable_epochs(256 * (start + 4) + longint'(rng.below(256)), EpochSpacing);
    checking = 1'b1;
    if (with_lock) start_channel(locked_cfg);
    start_channel(held_cfg);

    // capture of both bands
    track_until(start + blocks);
    current_round(round);
    block = longint'(round) + 8;
    snap_start = 256 * block;
    snap_command(block, 1'b1, 1'b1, RespOkay, "capture L1 and L2");
    expect_read(RegSnapL2StartLo, '1, snap_start[31:0], RespOkay, "SNAP_L2_START_LO");
    step_name = "capturing";
    do begin
      track_until(longint'(dut.round) + 64);
      host.read_value(RegSnapStatus, value);
    end while (value[1] || value[5]);
    expect_read(RegSnapStatus, 32'h77, 32'h11, RespOkay, "both bands valid");
    model_both_bands(snap_start);

    // an L1 search of the same snapshot comes first
    prns = (32'd1 << (locked_sat.prn - 1)) | (32'd1 << (l2_sat.prn - 1));
    acq_request(prns, 3, 2, int'(locked_sat.doppler_hz * AcqRatePerHz), 1048576, 32'h07FF_07FF,
                7);
    expect_write(RegAcqStart, 32'd1, RespOkay, "ACQ_START L1");
    expect_write(RegSnapRelease, 32'd1, RespSlverr, "release during the L1 search");
    wait_search_done(2_000_000, cycles);
    acq_searches++;
    check_records(prns, acq_searches, snap_start, results);

    // one PRN per CM search, and CM only on L2
    expect_write(RegAcqMode, 32'd3, RespOkay, "ACQ_MODE CM on L2");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START CM with two PRNs");
    expect_write(RegAcqMode, 32'd2, RespOkay, "ACQ_MODE CM on L1");
    expect_write(RegAcqPrns, 32'd1 << (l2_sat.prn - 1), RespOkay, "ACQ_PRNS");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START CM on L1");
    expect_write(RegAcqMode, 32'd1, RespOkay, "ACQ_MODE C/A on L2");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START C/A on L2");

    // window from the host around the signal
    if (with_lock) wait_epoch_done();
    truth = truth_cm_position(l2_sat, snap_start);
    width_exp = 7;
    window_chip = (int'($floor(truth * 1023.0 / 4096.0)) - 10 - int'(rng.below(12)) + CmLength)
        % CmLength;
    centre = int'(l2_sat.doppler_hz * AcqRatePerHz) + rng.range(-100000, 100000);
    cm_request(l2_sat.prn, l2_sat.cm_reset, 3, 4, centre, 524288, width_exp, window_chip, 1'b0,
               0);
    run_cm_search(l2_sat.prn, snap_start, result);
    check_cm_truth(l2_sat, snap_start, result);

    // sources that cannot place a window
    for (int k = 2; k >= 0; k--) begin
      want_status[k] = expected_status(chans[k], snap_start, latch);
      cm_request(l2_sat.prn, l2_sat.cm_reset, 3, 4, 0, 524288, 8, 0, 1'b1, chans[k]);
      cm_model.status = want_status[k];
      if (want_status[k] == 0) cm_model.latch_window(chans[k], latch, be_cfg.l1_if_rate);
      expect_write(RegAcqStart, 32'd1, RespOkay, "ACQ_START CM from an L1 channel");
      wait_search_done(1_000_000, cycles);
      check_cm_record(l2_sat.prn, snap_start, result);
    end
    if (want_status[0] != (with_lock ? 3 : 1) || want_status[1] != 2 || want_status[2] != 1)
    begin
      note_error($sformatf("sources gave status %0d, %0d and %0d", want_status[0],
                           want_status[1], want_status[2]));
    end
    expect_read(RegAcqCount, '1, 32'(acq_searches), RespOkay, "ACQ_COUNT");

    expect_write(RegSnapRelease, 32'd1, RespOkay, "release after the searches");
    expect_read(RegAcqLatchHeld, '1, 32'd0, RespOkay, "ACQ_LATCH_HELD after the release");
    expect_write(RegAcqStart, 32'd1, RespSlverr, "ACQ_START CM after the release");
    current_round(round);
    settle(round);
    check_measurements(chans[0], last);
    if (with_lock && (last[6][33:32] != 2'(LockPll) || last[6][27])) begin
      note_error($sformatf("last record of ch%0d: state %0d bit sync %0d", chans[0],
                           last[6][33:32], last[6][27]));
    end
  endtask

  // CM window from a tracked L1 channel
  task automatic test_acq_cm_l1();
    hwk_env_sat      l1_sat;
    hwk_env_sat      l2_sat;
    int              chan;
    int              limit;
    int              status;
    hwk_env_chan_cfg cfg;
    longint          round;
    longint          start;
    longint          epoch_block;
    longint          synced_block;
    longint unsigned block;
    longint unsigned snap_start;
    longint          cycles;
    logic [31:0]     prns;
    logic [31:0]     value;
    acq_result_t     results[$];
    acq_result_t     result;
    latch_t          latch;
    latch_words_t    entry;
    latch_words_t    want;
    meas_record_t    last;

    if (!$value$plusargs("limit=%d", limit)) limit = 6000;
    l1_sat = l1_satellite(1 + rng.below(32), 50.0, 1'b1);
    gen.add(l1_sat);

    // L2 of the same satellite, CM epochs on the L1 bit edges
    l2_sat = l2_satellite(l1_sat.prn, 50.0);
    l2_sat.doppler_hz = l1_sat.doppler_hz * 60.0 / 77.0;
    l2_sat.code_phase_chips = l1_sat.code_phase_chips;
    l2_sat.with_data = 1'b1;
    l2_sat.nav_bits = l1_sat.nav_bits;
    gen.add(l2_sat);
    chan = int'(rng.below(NumL1Channels));
    $display("PRN %0d at %0.0f Hz on ch%0d", l1_sat.prn, l1_sat.doppler_hz, chan);

    snap_model = new();
    snap_l2_model = new();
    acq_model = new();
    cm_model = new();
    u_rf.set_ratio(4.0);
    reset_all();
    align_pairs();
    program_tracking(2, 4, 1, 1, 2);
    snapshot_setup();

    // block-aligned epochs, so that one can fall on the capture start
    current_round(round);
    start = round + 6;
    cfg = near_truth(chan, l1_sat, start, 50.0, 0.15);
    epoch_block = start + 4;
    enable_epochs(256 * epoch_block, 163840);
    checking = 1'b1;
    start_channel(cfg);

    step_name = "waiting for bit sync";
    synced_block = -1;
    while (synced_block < 0 && longint'(dut.round) < start + limit) begin
      track_until(longint'(dut.round) + 128);
      if (dump_infos[chan].size() > 0 && dump_infos[chan][$].lock_out.flags.bit_sync
          && dump_infos[chan][$].lock_out.flags.state == LockPll) begin
        synced_block = longint'(dump_infos[chan][$].effective_block);
      end
    end
    if (synced_block < 0) begin
      note_error($sformatf("no PLL and bit sync within %0d blocks", limit));
      return;
    end
    $display("PLL and bit sync at block %0d", synced_block);

    // capture on the next epoch that is far enough ahead
    current_round(round);
    block = longint'(epoch_block);
    while (longint'(block) < round + 8) block += 640;
    snap_start = 256 * block;
    snap_command(block, 1'b1, 1'b1, RespOkay, "capture L1 and L2 on an epoch");
    step_name = "capturing";
    do begin
      track_until(longint'(dut.round) + 64);
      host.read_value(RegSnapStatus, value);
    end while (value[1] || value[5]);
    expect_read(RegSnapStatus, 32'h77, 32'h11, RespOkay, "both bands valid");
    model_both_bands(snap_start);

    // the L1 entry is the epoch latch of the capture start
    status = expected_status(chan, snap_start, latch);
    read_latch_entry(chan, entry);
    latch.kind = LatchSnapshot;
    latch_layout(latch, want);
    compare_latch(chan, entry, want, "the model's epoch latch");

    // L1 search first, on the same snapshot
    prns = (32'd1 << (l1_sat.prn - 1)) | (32'd1 << (l1_sat.prn % 32));
    acq_request(prns, 5, 2, int'(l1_sat.doppler_hz * AcqRatePerHz), 1048576, 32'h07FF_07FF, 7);
    expect_write(RegAcqStart, 32'd1, RespOkay, "ACQ_START L1");
    expect_write(RegSnapRelease, 32'd1, RespSlverr, "release during the L1 search");
    wait_search_done(2_000_000, cycles);
    acq_searches++;
    check_records(prns, acq_searches, snap_start, results);

    // CM window and Doppler centre from the channel
    wait_epoch_done();
    status = expected_status(chan, snap_start, latch);
    if (status != 0) note_error($sformatf("ch%0d cannot place the window (status %0d)", chan,
                                          status));
    cm_request(l2_sat.prn, l2_sat.cm_reset, 3, 4, 0, 262144, 8, 0, 1'b1, chan);
    cm_model.status = status;
    cm_model.latch_window(chan, latch, be_cfg.l1_if_rate);
    $display("window from ch%0d: start %0d, centre %0d (%0.1f Hz, signal %0.1f Hz)", chan,
             cm_model.window_start, cm_model.centre, real'(cm_model.centre) / AcqRatePerHz,
             l2_sat.doppler_hz);
    run_cm_search(l2_sat.prn, snap_start, result);
    check_cm_truth(l2_sat, snap_start, result);

    expect_write(RegSnapRelease, 32'd1, RespOkay, "release after the CM search");
    expect_read(RegAcqLatchHeld, '1, 32'd0, RespOkay, "ACQ_LATCH_HELD after the release");
    current_round(round);
    settle(round);
    check_measurements(chan, last);
    if (last[6][33:32] != 2'(LockPll) || !last[6][27]) begin
      note_error($sformatf("last record of ch%0d: state %0d bit sync %0d", chan, last[6][33:32],
                           last[6][27]));
    end
  endtask
