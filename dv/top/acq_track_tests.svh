  typedef hwk_model_be_pkg::record_words_t meas_record_t;
  typedef logic [31:0] latch_words_t[16];

  localparam logic [39:0] MeasRingBase = 40'h20_0010_0000;
  localparam int unsigned MeasRingSize = 64;
  localparam int unsigned EpochSpacing = 163680;

  int          measurements_checked = 0;
  int          entries_compared = 0;
  logic [31:0] meas_read_index = 0;

  // truth of one satellite at design sample s
  function automatic real truth_time(longint sample);
    return real'(sample + sample_offset) / SampleRateHz;
  endfunction

  function automatic real truth_code(hwk_env_sat item, longint sample);
    real t;
    t = truth_time(sample);
    return item.code_phase_chips + ChipRateHz * t
        + (item.doppler_hz * t + 0.5 * item.doppler_rate_hz_s * t * t) / L1CyclesPerChip;
  endfunction

  function automatic real truth_doppler(hwk_env_sat item, longint sample);
    return item.doppler_hz + item.doppler_rate_hz_s * truth_time(sample);
  endfunction

  function automatic real folded(real value, real span);
    real result;
    result = value - span * $floor(value / span);
    if (result >= span / 2.0) result -= span;
    return result;
  endfunction

  function automatic real absolute(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real replica_chips(nco_state_t nco);
    return real'(nco.code_period) * CaLength + real'(nco.code_chip)
        + real'(nco.code_frac) / 4294967296.0;
  endfunction

  // loop gains and lock settings
  task automatic program_tracking(int cn0_window, int pll_on, int bs_min, int bs_margin,
                                  int bs_length);
    int l1_rate;
    l1_rate = int'(longint'(IfL1Hz / SampleRateHz * 4294967296.0));
    expect_write(RegL1IfRate, l1_rate, RespOkay, "L1_IF_RATE");
    be_cfg.l1_if_rate = l1_rate;

    for (int set = 0; set < 2; set++) begin
      tracking_gain(set, hwk_model_be_pkg::GainC1, set == 0 ? 614 : 492, 10);
      tracking_gain(set, hwk_model_be_pkg::GainC2, set == 0 ? 199 : 315, set == 0 ? 10 : 14);
      tracking_gain(set, hwk_model_be_pkg::GainC3, set == 1 ? 268 : 0, 20);
      tracking_gain(set, hwk_model_be_pkg::GainF2, set == 0 ? 1024 : 0, 10);
      tracking_gain(set, hwk_model_be_pkg::GainF3, 0, 0);
      tracking_gain(set, hwk_model_be_pkg::GainD1, 512, 10);
      tracking_gain(set, hwk_model_be_pkg::GainD2, 256, 14);
    end

    expect_write(RegLockPllCount, (32'd10 << 8) | 32'(pll_on), RespOkay, "LOCK_PLL_COUNT");
    be_cfg.pll_on = pll_on;
    be_cfg.pll_off = 10;
    expect_write(RegLockCn0Win, 32'(cn0_window), RespOkay, "LOCK_CN0_WIN");
    be_cfg.cn0_window = cn0_window;
    expect_write(RegLockBsMin, 32'(bs_min), RespOkay, "LOCK_BS_MIN");
    be_cfg.bs_min = bs_min;
    expect_write(RegLockBsCtrl, (32'(bs_length) << 8) | 32'(bs_margin), RespOkay,
                 "LOCK_BS_CTRL");
    be_cfg.bs_margin = bs_margin;
    be_cfg.bs_int_len = bs_length;

    expect_write(RegMeasBaseLo, MeasRingBase[31:0], RespOkay, "MEAS_BASE_LO");
    expect_write(RegMeasBaseHi, 32'(MeasRingBase[39:32]), RespOkay, "MEAS_BASE_HI");
    expect_write(RegMeasSize, MeasRingSize, RespOkay, "MEAS_SIZE");
    expect_write(RegMeasRd, 32'd0, RespOkay, "MEAS_RD");
    expect_write(RegMeasCtrl, 32'd1, RespOkay, "MEAS_CTRL enable");
  endtask

  task automatic tracking_gain(int set, hwk_model_be_pkg::gain_e which, int value, int shift);
    logic [31:0] word;
    word = (32'(shift) << 16) | (32'(value) & 32'h0000_FFFF);
    expect_write(RegCoefC1 + 16'(32 * set + 4 * int'(which)), word, RespOkay,
                 $sformatf("COEF set %0d gain %0d", set, which));
    be_cfg.coef[set][which] = word;
  endtask

  // model level with the design, ring drained
  task automatic track_until(longint block);
    logic [31:0] value;
    step_name = $sformatf("running to round %0d", block);
    while (longint'(dut.round) < block) begin
      wait_cycles(30000);
      collect();
      feed_model(longint'(dut.round) + 1);
      sb.compare();
      host.read_value(RegMeasWr, value);
      expect_write(RegMeasRd, value, RespOkay, "MEAS_RD");
    end
  endtask

  function automatic bit meas_record(int index, output meas_record_t words);
    int count;
    count = 0;
    foreach (u_mem.completed[k]) begin
      if (u_mem.completed[k].id != 4'd0 || u_mem.completed[k].resp != RespOkay) continue;
      if (count == index) begin
        words = u_mem.completed[k].data;
        return 1'b1;
      end
      count++;
    end
    return 1'b0;
  endfunction

  function automatic bit find_measurement(int chan, longint sample, output meas_record_t words);
    foreach (u_mem.completed[k]) begin
      if (u_mem.completed[k].id != 4'd0 || u_mem.completed[k].resp != RespOkay) continue;
      if (longint'(u_mem.completed[k].data[0]) == sample
          && int'(u_mem.completed[k].data[6][5:0]) == chan) begin
        words = u_mem.completed[k].data;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // measurement records against the model
  function automatic void check_measurements(int track_chan, output meas_record_t last);
    foreach (last[k]) last[k] = '0;
    foreach (u_mem.completed[k]) begin
      meas_record_t words;
      meas_record_t want;
      longint       sample;
      int           chan;
      if (u_mem.completed[k].id != 4'd0 || u_mem.completed[k].resp != RespOkay) continue;
      words  = u_mem.completed[k].data;
      chan   = int'(words[6][5:0]);
      sample = longint'(words[0]);
      if (!model_epoch_latches.exists(key(chan, sample)) || !model_fields.exists(key(chan, sample)))
      begin
        if (sample >> 8 < model_block) begin
          note_error($sformatf("record ch%0d epoch %0d has no model record", chan, sample));
        end
        continue;
      end
      hwk_model_be_pkg::build_record(model_epoch_latches[key(chan, sample)],
                                     model_fields[key(chan, sample)], running_mode(chan, sample),
                                     1'b1, 1'b0, 1'b0, words[7][31:0], want);
      for (int word = 0; word < 8; word++) begin
        if (words[word] !== want[word]) begin
          note_error($sformatf("record ch%0d epoch %0d word %0d: %h, expected %h", chan, sample,
                               word, words[word], want[word]));
        end
      end
      measurements_checked++;
      if (chan == track_chan) last = words;
    end
  endfunction

  function automatic chan_mode_e running_mode(int chan, longint sample);
    hwk_env_chan_cfg cfg;
    cfg = cfg_for(chan, sample >> OffsetW);
    if (cfg == null) return ModeCa;
    return chan_mode_e'(cfg.mode);
  endfunction

  // ACQ_LATCH words of one latch
  function automatic void latch_layout(latch_t latch, output latch_words_t words);
    foreach (words[k]) words[k] = '0;
    words[0] = latch.sample[31:0];
    words[1] = latch.sample[63:32];
    words[2] = latch.nco.carr_frac;
    words[3] = latch.nco.carr_int;
    words[4] = latch.nco.code_frac;
    words[5][14:0] = latch.nco.code_chip;
    words[5][22:16] = latch.nco.code_period;
    words[5][30:24] = latch.nco.aid_rem;
    words[6] = latch.rates.carr_rate;
    words[7] = latch.rates.code_rate;
    words[8] = latch.rates.aid_q;
    words[9][6:0] = latch.rates.aid_r;
    words[9][7] = latch.rates.aid_en;
    words[9][12:8] = latch.rates.int_len;
    words[10][7:0] = latch.gen;
    words[10][13:8] = latch.chan;
    words[10][16] = latch.kind;
  endfunction

  // the latch fields that a measurement record carries
  function automatic void record_latch(meas_record_t words, output latch_t latch);
    latch = '0;
    latch.kind = LatchSnapshot;
    latch.chan = channel_t'(words[6][5:0]);
    latch.gen = generation_t'(words[6][23:16]);
    latch.sample = words[0];
    latch.nco.carr_frac = words[1][31:0];
    latch.nco.carr_int = words[1][63:32];
    latch.nco.code_frac = words[2][31:0];
    latch.nco.code_chip = words[2][46:32];
    latch.nco.code_period = words[2][54:48];
    latch.nco.aid_rem = words[2][62:56];
    latch.rates.carr_rate = words[3][31:0];
    latch.rates.code_rate = words[3][63:32];
    latch.rates.aid_q = words[5][31:0];
    latch.rates.aid_r = words[5][38:32];
    latch.rates.aid_en = words[5][39];
    latch.rates.int_len = words[5][44:40];
  endfunction

  function automatic string latch_field(int word);
    string names[11] = '{"sample low", "sample high", "carr_frac", "carr_int", "code_frac",
                         "code_chip, code_period, aiding remainder", "carrier rate", "code rate",
                         "aiding q", "aiding r, enable, integration length",
                         "generation, channel, kind"};
    if (word < 11) return names[word];
    return "unused";
  endfunction

  task automatic read_latch_entry(int chan, output latch_words_t words);
    for (int k = 0; k < 16; k++) begin
      logic [1:0] resp;
      host.read(RegAcqLatch + 16'(64 * chan + 4 * k), words[k], resp);
      if (resp != RespOkay) note_error($sformatf("ACQ_LATCH ch%0d word %0d answered %0d", chan, k,
                                                 resp));
    end
  endtask

  function automatic void compare_latch(int chan, latch_words_t seen, latch_words_t want,
                                        string against);
    entries_compared++;
    for (int k = 0; k < 16; k++) begin
      if (seen[k] !== want[k]) begin
        note_error($sformatf("ACQ_LATCH ch%0d word %0d (%s): %h, %s gives %h", chan, k,
                             latch_field(k), seen[k], against, want[k]));
      end
    end
  endfunction

  // cold start handed to tracking
  task automatic test_acq_track();
    hwk_env_sat      item;
    int              absent;
    logic [31:0]     prns;
    int              bin_count;
    int              length;
    int              step;
    int              blocks;
    real             cn0;
    bit              want_bit_sync;
    longint unsigned block;
    longint unsigned start;
    longint          cycles;
    longint          round;
    longint          track_start;
    acq_result_t     results[$];
    acq_result_t     found;
    bit              have_found;
    real             doppler;
    real             position;
    real             lag;
    int              want_bin;
    int              chan;
    hwk_env_chan_cfg cfg;
    meas_record_t    last;
    lock_out_t       lock;
    writeback_t      wb;
    dump_info_t      info;
    longint          sample;
    real             carrier_error;
    real             code_error;
    real             edge_error;

    if (!$value$plusargs("bins=%d", bin_count)) bin_count = 9;
    if (!$value$plusargs("length=%d", length)) length = 4;
    if (!$value$plusargs("step=%d", step)) step = 524288;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 2700;
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 50.0;
    want_bit_sync = !$test$plusargs("no_bit_sync");

    item = new();
    item.prn = 1 + rng.below(32);
    item.doppler_hz = real'(rng.range(-1000, 1000));
    item.code_phase_chips = real'(rng.below(1023 * 64)) / 64.0;
    item.carrier_phase_cycles = rng.uniform();
    item.cn0_dbhz = cn0;
    item.with_data = 1'b1;
    item.nav_bits = new[2];
    item.nav_bits[0] = 1'b0;
    item.nav_bits[1] = 1'b1;
    gen.add(item);
    absent = item.prn % 32 + 1;
    prns = (32'd1 << (item.prn - 1)) | (32'd1 << (absent - 1));
    $display("PRN %0d at %0.0f Hz and chip %0.3f, PRN %0d absent", item.prn, item.doppler_hz,
             item.code_phase_chips, absent);

    snap_model = new();
    acq_model = new();
    u_rf.set_ratio(4.0);
    reset_all();
    align_pairs();
    program_tracking(2, 4, 1, 1, 2);

    // capture and search
    expect_write(RegSnapL1IfRate, if_rate_l1(), RespOkay, "SNAP_L1_IF_RATE");
    expect_write(RegSnapShift, 32'd8, RespOkay, "SNAP_SHIFT");
    acq_ring_enable();
    host.read_sample_index(start);
    block = start / 256 + 16;
    start = 256 * block;
    snap_command(block, 1'b1, 1'b0, RespOkay, "capture L1");
    wait_snap_valid(2_000_000);
    model_snapshot(start, 8);
    acq_request(prns, bin_count, length, 0, step, 32'h07FF_07FF, 7);
    expect_write(RegAcqStart, 32'd1, RespOkay, "ACQ_START");
    wait_search_done(2_000_000, cycles);
    check_records(prns, 1, start, results);
    expect_write(RegSnapRelease, 32'd1, RespOkay, "release");

    have_found = 1'b0;
    foreach (results[k]) begin
      if (results[k].prn == item.prn) begin
        found = results[k];
        have_found = 1'b1;
      end
    end
    if (!have_found) begin
      note_error("no result for the present PRN");
      return;
    end
    lag = true_lag(item, start);
    want_bin = int'($floor(item.doppler_hz * AcqRatePerHz / real'(step) + 0.5)) + bin_count / 2;
    if (found.bin != want_bin || circular_distance(real'(found.lag), lag) > 2) begin
      note_error($sformatf("PRN %0d found at bin %0d lag %0d, signal at %0.0f Hz lag %.1f",
                           item.prn, found.bin, found.lag, item.doppler_hz, lag));
    end

    // snapshot output 0 holds the code at chip -lag * 1023 / 2048
    doppler = real'(found.rate) / AcqRatePerHz;
    current_round(round);
    track_start = round + 8;
    position = -real'(found.lag) * 1023.0 / 2048.0
        + (real'(256 * track_start - longint'(start)) - SnapOutputCentre)
        * (ChipRateHz + doppler / L1CyclesPerChip) / SampleRateHz;
    position = position - real'(CaLength) * $floor(position / real'(CaLength));
    chan = int'(rng.below(NumL1Channels));
    cfg = new_ca(chan, track_start, doppler, position);
    cfg.prn = item.prn;
    cfg.early_spacing = 512;
    cfg.very_early_spacing = 1024;
    cfg.hold = 1'b0;
    cfg.coef_set = 0;
    cfg.set_code_state();
    $display("handover: %s, carrier %0.1f Hz and code %0.3f chip from the truth",
             cfg.describe(), doppler - truth_doppler(item, 256 * track_start),
             folded(position - truth_code(item, 256 * track_start), real'(CaLength)));
    enable_epochs(256 * (track_start + 4) + longint'(rng.below(256)), EpochSpacing);
    checking = 1'b1;
    start_channel(cfg);

    // pull-in and lock
    track_until(track_start + blocks);
    settle(track_start + blocks);
    check_measurements(chan, last);
    if (dump_infos[chan].size() == 0 || wb_log[chan].size() == 0) begin
      note_error("no dumps or write-backs of the tracking channel");
      return;
    end
    lock = dump_infos[chan][$].lock_out;
    $display("model lock: state %0d pl %0d cl %0d bs %0d cn0 %0.2f dB-Hz", lock.flags.state,
             lock.flags.phase_lock, lock.flags.code_lock, lock.flags.bit_sync,
             real'(lock.cn0) / 256.0);
    if (lock.flags.state != LockPll || !lock.flags.code_lock
        || (want_bit_sync && !lock.flags.bit_sync)) begin
      note_error($sformatf("no lock after %0d blocks: state %0d cl %0d bs %0d", blocks,
                           lock.flags.state, lock.flags.code_lock, lock.flags.bit_sync));
    end
    if (last[6][33:32] != 2'(LockPll) || !last[6][26] || (want_bit_sync && !last[6][27])) begin
      note_error($sformatf("last record shows no lock: state %0d cl %0d bs %0d", last[6][33:32],
                           last[6][26], last[6][27]));
    end

    // final replica against the truth
    wb = wb_log[chan][$];
    info = dump_infos[chan][$];
    sample = 256 * (longint'(wb.block) + 1);
    carrier_error = real'(info.rates.carr_rate - cfg.carr_rate) * SampleRateHz / 4294967296.0
        + doppler - truth_doppler(item, sample);
    code_error = folded(replica_chips(wb.dyn.nco) - truth_code(item, sample), real'(CaLength));
    edge_error = folded(replica_chips(wb.dyn.nco) - truth_code(item, sample),
                        real'(CaLength * CaPeriodsPerBit));
    $display("final: carrier %0.3f Hz, code %0.4f chip, bit edge %0.4f chip", carrier_error,
             code_error, edge_error);
    if (absolute(carrier_error) > 5.0) note_error($sformatf("carrier error %0.2f Hz",
                                                            carrier_error));
    if (absolute(code_error) > 0.05) note_error($sformatf("code error %0.4f chip", code_error));
    if (want_bit_sync && absolute(edge_error) > 0.5) begin
      note_error($sformatf("bit sync off the data edge by %0.2f ms", edge_error / CaLength));
    end
    if (measurements_checked < 2) begin
      note_error($sformatf("only %0d records compared", measurements_checked));
    end
  endtask

  // snapshot latch store against epoch latches
  task automatic test_acq_latches();
    int              offset;
    int              count;
    bit              full;
    int              channels[$];
    hwk_env_chan_cfg cfgs[NumChannels];
    longint          round;
    longint          start;
    longint unsigned block;
    longint          snap_start;
    longint          epoch;
    logic [31:0]     value;
    logic [31:0]     held_mask;
    latch_words_t    entries[NumL1Channels];
    meas_record_t    last;

    if (!$value$plusargs("epoch_offset=%d", offset)) offset = 0;
    if (!$value$plusargs("channels=%d", count)) count = 4;
    full = $test$plusargs("full");
    u_rf.set_ratio(4.0);
    snap_model = new();
    acq_model = new();
    reset_all();
    align_pairs();
    program_tracking(2, 4, 1, 1, 2);
    expect_write(RegSnapL1IfRate, if_rate_l1(), RespOkay, "SNAP_L1_IF_RATE");

    // held L1 channels and one L2 channel
    current_round(round);
    start = round + 6;
    while (channels.size() < count) begin
      int chan;
      chan = int'(rng.below(NumL1Channels));
      if (!(chan inside {channels})) channels.push_back(chan);
    end
    channels.push_back(NumL1Channels + int'(rng.below(NumL1Channels)));
    held_mask = '0;
    foreach (channels[k]) begin
      int int_lengths[6] = '{1, 2, 4, 5, 10, 20};
      if (channels[k] < NumL1Channels) begin
        cfgs[channels[k]] = new_ca(channels[k], start, real'(rng.range(-4000, 4000)),
                                   1023.0 * rng.uniform());
        cfgs[channels[k]].int_len = int_lengths[rng.below(6)];
        held_mask[channels[k]] = 1'b1;
      end else begin
        cfgs[channels[k]] = new_cm(channels[k], start, real'(rng.range(-4000, 4000)));
      end
      start_channel(cfgs[channels[k]]);
    end

    block = longint'(start) + 10;
    snap_start = 256 * longint'(block);
    epoch = snap_start + offset;
    $display("capture at %0d, epochs from %0d, L1 channels %b", snap_start, epoch, held_mask);
    enable_epochs(epoch, EpochSpacing);
    checking = 1'b1;
    snap_command(block, 1'b1, 1'b0, RespOkay, "capture L1");

    // the first epoch's records are complete
    step_name = "waiting for the first epoch";
    do begin
      wait_cycles(4000);
      host.read_value(RegEpochCount, value);
    end while (value == 0);
    wait_cycles(4000);
    collect();
    feed_model(longint'(dut.round) + 1);
    expect_read(RegAcqLatchHeld, '1, held_mask, RespOkay, "ACQ_LATCH_HELD after the capture start");

    for (int chan = 0; chan < NumL1Channels; chan++) begin
      latch_words_t want;
      latch_t       latch;
      meas_record_t words;
      read_latch_entry(chan, entries[chan]);
      if (!held_mask[chan]) begin
        foreach (want[k]) want[k] = '0;
        compare_latch(chan, entries[chan], want, "an entry that is not held");
        continue;
      end

      // increment sum of the staging
      latch = '0;
      latch.kind = LatchSnapshot;
      latch.chan = channel_t'(chan);
      latch.gen = generation_t'(cfgs[chan].gen);
      latch.sample = sample_index_t'(snap_start);
      latch.nco = hwk_env_nco_ref::at(cfgs[chan], snap_start);
      latch.rates = rates_of(cfgs[chan]);
      latch_layout(latch, want);
      compare_latch(chan, entries[chan], want, "the increment sum");
      if (offset != 0) continue;

      // epoch latch of the same sample
      if (!model_epoch_latches.exists(key(chan, snap_start))) begin
        note_error($sformatf("the model has no epoch latch of ch%0d at %0d", chan, snap_start));
      end else begin
        latch = model_epoch_latches[key(chan, snap_start)];
        latch.kind = LatchSnapshot;
        latch_layout(latch, want);
        compare_latch(chan, entries[chan], want, "the model's epoch latch");
      end
      if (!find_measurement(chan, snap_start, words)) begin
        note_error($sformatf("no measurement record of ch%0d at %0d", chan, snap_start));
      end else begin
        record_latch(words, latch);
        latch_layout(latch, want);
        compare_latch(chan, entries[chan], want, "the measurement record");
      end
    end

    // a later epoch during the capture leaves the store alone
    step_name = "waiting for the second epoch";
    do begin
      wait_cycles(30000);
      collect();
      feed_model(longint'(dut.round) + 1);
      sb.compare();
      host.read_value(RegEpochCount, value);
    end while (value < 2);
    expect_read(RegSnapStatus, 32'h7, 32'h2, RespOkay, "L1 still capturing at the second epoch");
    foreach (channels[k]) begin
      latch_words_t again;
      if (channels[k] >= NumL1Channels) continue;
      read_latch_entry(channels[k], again);
      compare_latch(channels[k], again, entries[channels[k]], "the entry before the second epoch");
    end
    if (full) begin
      wait_snap_valid(2_000_000);
      foreach (channels[k]) begin
        latch_words_t again;
        if (channels[k] >= NumL1Channels) continue;
        read_latch_entry(channels[k], again);
        compare_latch(channels[k], again, entries[channels[k]], "the entry before the capture end");
      end
    end

    expect_read(RegOverrunLo, '1, 32'd0, RespOkay, "OVERRUN_LO");
    expect_read(RegOverrunHi, '1, 32'd0, RespOkay, "OVERRUN_HI");

    // the release clears every held mark
    expect_write(RegSnapRelease, 32'd1, RespOkay, "release");
    expect_read(RegAcqLatchHeld, '1, 32'd0, RespOkay, "ACQ_LATCH_HELD after the release");
    foreach (channels[k]) begin
      latch_words_t again;
      latch_words_t zero;
      if (channels[k] >= NumL1Channels) continue;
      foreach (zero[j]) zero[j] = '0;
      read_latch_entry(channels[k], again);
      compare_latch(channels[k], again, zero, "a released entry");
    end

    current_round(round);
    settle(round);
    check_measurements(-1, last);
    $display("%0d store entries and %0d measurement records compared", entries_compared,
             measurements_checked);
    if (measurements_checked < 2 * channels.size()) begin
      note_error($sformatf("only %0d records compared", measurements_checked));
    end
  endtask
