  typedef hwk_model_be_pkg::record_words_t record_words_t;
  typedef hwk_model_be_pkg::ho_state_e ho_state_e;

  localparam int unsigned EpochPeriod = 163680;
  localparam int unsigned RingSize = 64;
  localparam real PeriodChips = real'(L2CompositeLength);
  localparam real ClChips = 2.0 * real'(ClLength);

  hwk_env_sat      sat_l2;
  hwk_env_chan_cfg l2_cfg;
  hwk_env_chan_cfg guide_cfg;
  int              l2_if;
  int              ho_periods;
  logic [26:0]     jump_rows[LfsrW];
  logic [39:0]     ring_base;
  int              records_checked = 0;
  int              mode_mismatches = 0;
  int              status_checks = 0;
  int              status_mismatches = 0;
  longint          status_checked_sample = -1;

  // per pass: the dump count at its start and the search winner
  int              pass_start[2] = '{-1, -1};
  int              pass_hyp[2] = '{-1, -1};

  // truth of the L2 signal at design sample s
  function automatic real true_time(longint sample);
    return real'(sample + sample_offset) / SampleRateHz;
  endfunction

  function automatic real true_code_l2(hwk_env_sat item, longint front_end_sample);
    real t;
    t = real'(front_end_sample) / SampleRateHz;
    return item.code_phase_chips + ChipRateHz * t
        + (item.doppler_hz * t + 0.5 * item.doppler_rate_hz_s * t * t) / L2CyclesPerChip;
  endfunction

  function automatic real true_doppler_l2(hwk_env_sat item, longint front_end_sample);
    return item.doppler_hz + item.doppler_rate_hz_s * real'(front_end_sample) / SampleRateHz;
  endfunction

  // CL period class of the signal at a CM epoch of the replica
  function automatic int true_class(hwk_env_sat item, longint front_end_sample);
    longint periods;
    periods = longint'($floor(true_code_l2(item, front_end_sample) / PeriodChips + 0.5));
    return int'((periods + item.cl_shift) % CmPeriodsPerCl);
  endfunction

  function automatic real wrap_real(real value, real span);
    real folded;
    folded = value - span * $floor(value / span);
    if (folded >= span / 2.0) folded -= span;
    return folded;
  endfunction

  // J = A^10230 for the LFSR step A, row r giving bit r of the jumped state
  function automatic void make_jump_rows(logic [26:0] poly, output logic [26:0] rows[LfsrW]);
    logic [26:0] column;
    foreach (rows[r]) rows[r] = '0;
    for (int c = 0; c < LfsrW; c++) begin
      column = 27'd1 << c;
      repeat (CmLength) column = (column >> 1) ^ (column[0] ? poly : 27'd0);
      for (int r = 0; r < LfsrW; r++) rows[r][c] = column[r];
    end
  endfunction

  function automatic hwk_env_sat new_l2_sat(hwk_env_rng source, real cn0);
    hwk_env_sat item;
    item = new();
    item.l2 = 1'b1;
    item.prn = 1 + source.below(32);
    item.doppler_hz = real'(source.range(-2300, 2300));
    item.code_phase_chips = real'(source.below(2 * ClLength)) + real'(source.below(64)) / 64.0;
    item.carrier_phase_cycles = source.uniform();
    item.cn0_dbhz = cn0;
    item.cm_reset = 27'(source.next32() | 1);
    item.cl_reset = 27'(source.next32() | 2);
    return item;
  endfunction

  // L2 loops as in the closed-loop bench (K1 0.3, K2 0.03 per dump for the carrier, 0.25 and
  // 0.016 for the code), and lock counts short enough that CM locks within a few dumps
  function automatic void model_settings(be_config_t cfg, int if_rate, int periods);
    for (int set = 2; set < 4; set++) begin
      cfg.coef[set][hwk_model_be_pkg::GainC1] = (32'd13 << 16) | 32'd492;
      cfg.coef[set][hwk_model_be_pkg::GainC2] = (32'd20 << 16) | 32'd315;
      cfg.coef[set][hwk_model_be_pkg::GainC3] = '0;
      cfg.coef[set][hwk_model_be_pkg::GainF2] = '0;
      cfg.coef[set][hwk_model_be_pkg::GainF3] = '0;
      cfg.coef[set][hwk_model_be_pkg::GainD1] = (32'd13 << 16) | 32'd410;
      cfg.coef[set][hwk_model_be_pkg::GainD2] = (32'd20 << 16) | 32'd168;
    end
    cfg.l2_if_rate = if_rate;
    cfg.pll_on = 3;
    cfg.pll_off = 10;
    cfg.cn0_window = 2;
    cfg.ho_enable = 1'b1;
    cfg.ho_periods = periods;
    make_jump_rows(LfsrPolyReset, cfg.jump_row);
  endfunction

  task automatic program_handover();
    be_config_t want;
    want = new();
    l2_if = int'(longint'(IfL2Hz / SampleRateHz * 4294967296.0));
    model_settings(want, l2_if, ho_periods);
    expect_write(RegL2IfRate, l2_if, RespOkay, "L2_IF_RATE");
    for (int set = 2; set < 4; set++) begin
      for (int gain = 0; gain < 7; gain++) begin
        expect_write(RegCoefC1 + 16'(32 * set + 4 * gain), want.coef[set][gain], RespOkay,
                     $sformatf("COEF set %0d gain %0d", set, gain));
      end
    end
    expect_write(RegLockPllCount, (32'(want.pll_off) << 8) | 32'(want.pll_on), RespOkay,
                 "LOCK_PLL_COUNT");
    expect_write(RegLockCn0Win, 32'(want.cn0_window), RespOkay, "LOCK_CN0_WIN");
    foreach (want.jump_row[r]) begin
      expect_write(RegJumpRow + 16'(4 * r), 32'(want.jump_row[r]), RespOkay, "JUMP_ROW");
    end
    expect_write(RegHoThr, 32'h0201, RespOkay, "HO_THR");
    expect_write(RegHoCtrl, (32'(ho_periods) << 8) | 32'd1, RespOkay, "HO_CTRL");
    model_settings(be_cfg, l2_if, ho_periods);

    ring_base = {8'h20, 32'h0010_0000};
    expect_write(RegMeasBaseLo, ring_base[31:0], RespOkay, "MEAS_BASE_LO");
    expect_write(RegMeasBaseHi, 32'(ring_base[39:32]), RespOkay, "MEAS_BASE_HI");
    expect_write(RegMeasSize, RingSize, RespOkay, "MEAS_SIZE");
    expect_write(RegMeasRd, 32'd0, RespOkay, "MEAS_RD");
    expect_write(RegMeasCtrl, 32'd1, RespOkay, "MEAS_CTRL enable");
  endtask

  // composite code position of the truth and a staged period that differs from it by a random
  // number of CM periods, as after a CM search
  function automatic void stage_on_truth(hwk_env_chan_cfg cfg, hwk_env_sat item,
                                         longint front_end_sample, real carrier_error_hz,
                                         real code_error_chips, int period_offset);
    real position;
    real doppler;
    doppler = true_doppler_l2(item, front_end_sample);
    cfg.carr_rate = int'(longint'((IfL2Hz + doppler + carrier_error_hz) / SampleRateHz
                                  * 4294967296.0));
    cfg.code_rate = int'(longint'((ChipRateHz + doppler / L2CyclesPerChip) / SampleRateHz
                                  * 4294967296.0));
    position = true_code_l2(item, front_end_sample) + code_error_chips;
    position = position - ClChips * $floor(position / ClChips);
    cfg.code_chip = int'($floor(position)) % L2CompositeLength;
    cfg.code_period = (int'($floor(position / PeriodChips)) + period_offset) % CmPeriodsPerCl;
    cfg.code_frac = int'(longint'((position - $floor(position)) * 4294967296.0));
    if (cfg.code_chip == 0 && cfg.code_frac < cfg.code_rate) cfg.code_frac = cfg.code_rate;
  endfunction

  // a held C/A channel on another PRN gives the ring stream that finds sample index 0
  task automatic start_guide();
    longint round;
    current_round(round);
    guide_cfg = new_ca(0, round + 4, 0.0, 0.0);
    guide_cfg.prn = sat_l2.prn % 32 + 1;
    guide_cfg.set_code_state();
    model_skip[0] = 1'b1;
    sb.ignore[0] = 1'b1;
    start_channel(guide_cfg);
    checking = 1'b1;
    align();
  endtask

  task automatic start_l2(int unsigned chan);
    longint round;
    current_round(round);
    l2_cfg = new_cm(chan, round + 4, 0.0);
    l2_cfg.prn = sat_l2.prn;
    l2_cfg.cm_reset = 32'(sat_l2.cm_reset);
    l2_cfg.cl_reset = 32'(sat_l2.cl_reset);
    l2_cfg.early_spacing = 512;
    l2_cfg.very_early_spacing = 1024;
    l2_cfg.hold = 1'b0;
    l2_cfg.coef_set = 1;
    l2_cfg.aid_en = 1'b0;
    stage_on_truth(l2_cfg, sat_l2, 256 * longint'(l2_cfg.start_block) + sample_offset, 0.5, 0.1,
                   int'(rng.below(CmPeriodsPerCl)));
    l2_cfg.set_code_state();
    $display("start %s, truth class offset %0d", l2_cfg.describe(), sat_l2.cl_shift);
    enable_epochs(256 * (longint'(l2_cfg.start_block) + 8) + longint'(rng.below(256)),
                  EpochPeriod);
    start_channel(l2_cfg);
  endtask

  function automatic void keep_up();
    collect();
    feed_model(longint'(dut.round) + 1);
    sb.compare();
  endfunction

  // every record of the L2 channel against the model, with the mode in force
  function automatic void check_records();
    int chan;
    chan = int'(l2_cfg.chan);
    foreach (u_mem.completed[k]) begin
      record_words_t words;
      record_words_t want;
      longint        sample;
      chan_mode_e    mode;
      if (u_mem.completed[k].resp != RespOkay) continue;
      words  = u_mem.completed[k].data;
      sample = longint'(words[0]);
      if (int'(words[6][5:0]) != chan) continue;
      if (!model_epoch_latches.exists(key(chan, sample)) || !model_fields.exists(key(chan, sample)))
      begin
        if (sample >> 8 < model_block) begin
          note_error($sformatf("record ch%0d epoch %0d has no model record", chan, sample));
        end
        continue;
      end
      mode = be.mode_at(chan, longint'(sample >> OffsetW));
      hwk_model_be_pkg::build_record(model_epoch_latches[key(chan, sample)],
                                     model_fields[key(chan, sample)], mode, 1'b1, 1'b0, 1'b0,
                                     words[7][31:0], want);
      if (words[6][10:8] != want[6][10:8]) begin
        if (mode_mismatches == 0) begin
          $display("record ch%0d epoch %0d shows mode %0d, mode in force %0d", chan, sample,
                   words[6][10:8], want[6][10:8]);
        end
        mode_mismatches++;
        want[6][10:8] = words[6][10:8];
      end
      for (int word = 0; word < 8; word++) begin
        if (words[word] !== want[word]) begin
          note_error($sformatf("record ch%0d epoch %0d word %0d: %h, expected %h", chan, sample,
                               word, words[word], want[word]));
        end
      end
      records_checked++;
    end
  endfunction

  // HO_STATUS and CHAN_STATUS half a period after the newest L2 dump
  task automatic check_status();
    int chan;
    longint last;
    logic [31:0] want;
    hwk_model_be_pkg::dump_info_t info;
    chan_mode_e mode;
    logic [31:0] value;
    chan = int'(l2_cfg.chan);
    if (dump_infos[chan].size() == 0) return;
    info = dump_infos[chan][$];
    last = 256 * longint'(info.lock_in.block) + longint'(info.lock_in.offset);
    if (last == status_checked_sample) return;
    if (longint'(dut.sample_index) < last + 100000 || longint'(dut.sample_index) > last + 220000)
      return;
    status_checked_sample = last;
    want = 32'({be.state[chan].ho.report().hyp, 4'd0, be.state[chan].ho.report().pass,
                be.state[chan].ho.report().state});
    expect_read(RegHoStatus + 16'(4 * (chan - NumL1Channels)), 32'h0000_7F0F, want, RespOkay,
                "HO_STATUS");
    mode = be.mode_at(chan, longint'(dut.sample_index) >> OffsetW);
    host.chan_status(chan, value);
    if (value[2:0] != 3'(mode)) begin
      if (status_mismatches == 0) begin
        $display("CHAN_STATUS of ch%0d shows mode %0d, mode in force %0d", chan, value[2:0],
                 mode);
      end
      status_mismatches++;
    end
    status_checks++;
  endtask

  // The true class is set when pass 0 starts, by moving the signal's CL code by whole CM
  // periods. Only the CL chips change, and nothing before E0 uses them.
  function automatic void place_truth(int target, bit plant);
    int chan;
    longint start;
    longint front_end;
    real period_samples;
    int class_now;
    int n;
    chan = int'(l2_cfg.chan);
    start = 256 * longint'(dump_infos[chan][$].lock_in.block)
        + longint'(dump_infos[chan][$].lock_in.offset);
    front_end = start + sample_offset;
    period_samples = PeriodChips * 4294967296.0
        / real'(chans_newest_code_rate(chan));
    if (longint'(gen.hist_l2.size()) >= front_end + longint'(period_samples) - 4096) begin
      note_error("the signal has already passed E0 when pass 0 starts");
    end
    sat_l2.cl_shift = 0;
    class_now = true_class(sat_l2, front_end + longint'(period_samples));
    sat_l2.cl_shift = (target - class_now + CmPeriodsPerCl) % CmPeriodsPerCl;
    $display("pass 0 starts at %0d, true class at E0 set to %0d", start, target);

    // blank the CL code over the search period that tests the true class
    if (plant) begin
      n = target / 4;
      sat_l2.cl_off_first = front_end + longint'((1.0 + n) * period_samples) - 2000;
      sat_l2.cl_off_last = front_end + longint'((2.0 + n) * period_samples) + 2000;
      $display("CL code blanked over search period %0d", n);
    end
  endfunction

  function automatic int unsigned chans_newest_code_rate(int chan);
    return int'(models[chan].newest_rates().code_rate);
  endfunction

  function automatic longint dump_sample(int chan, int index);
    return 256 * longint'(dump_infos[chan][index].lock_in.block)
        + longint'(dump_infos[chan][index].lock_in.offset);
  endfunction

  // CM pull-in, the handover and CL tracking through the top, checked against the model
  task automatic test_handover();
    real    cn0;
    real    ratio;
    int     target;
    int     cl_dumps;
    int     limit_dumps;
    bit     plant;
    int     chan;
    int     seen_cl;
    int     truth;
    logic [31:0] value;
    hwk_model_be_pkg::hwk_ho_chan ho;

    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 50.0;
    if (!$value$plusargs("periods=%d", ho_periods)) ho_periods = 2;
    if (!$value$plusargs("class=%d", target)) target = -1;
    if (!$value$plusargs("cl_dumps=%d", cl_dumps)) cl_dumps = 4;
    if (!$value$plusargs("dumps=%d", limit_dumps)) limit_dumps = 90;
    plant = $test$plusargs("plant");
    if (target < 0) target = int'(rng.below(CmPeriodsPerCl));

    sat_l2 = new_l2_sat(rng, cn0);
    gen.add(sat_l2);
    if (!$value$plusargs("ratio=%f", ratio)) ratio = 3.0;
    reset_all();
    u_rf.set_ratio(ratio);
    program_handover();
    start_guide();
    chan = NumL1Channels + int'(rng.below(NumL1Channels));
    start_l2(chan);
    ho = be.state[chan].ho;

    seen_cl = 0;
    while (dump_infos[chan].size() < limit_dumps) begin
      step_name = $sformatf("handover state %0d pass %0d index %0d", ho.state, ho.pass, ho.index);
      wait_cycles(20000);
      keep_up();
      host.read_value(RegMeasWr, value);
      expect_write(RegMeasRd, value, RespOkay, "MEAS_RD");
      check_status();

      if (ho.state == hwk_model_be_pkg::HoSearch && ho.index == 0 && pass_start[ho.pass] < 0) begin
        pass_start[ho.pass] = dump_infos[chan].size();
        if (ho.pass == 0) place_truth(target, plant);
      end
      if (ho.state == hwk_model_be_pkg::HoVerify && pass_hyp[ho.pass] < 0) begin
        pass_hyp[ho.pass] = ho.hyp;
        truth = true_class(sat_l2, dump_sample(chan, pass_start[ho.pass]) + sample_offset);
        $display("pass %0d: search winner %0d, true class %0d, best %0d runner-up %0d", ho.pass,
                 ho.hyp, truth, ho.best, ho.runner);
      end
      if (ho.state == hwk_model_be_pkg::HoTrack) begin
        seen_cl = 0;
        for (int k = dump_infos[chan].size() - 1; k >= 0; k--) begin
          if (dump_infos[chan][k].lock_in.mode != ModeCl) break;
          seen_cl++;
        end
        if (seen_cl >= cl_dumps) break;
      end
      if (ho.state == hwk_model_be_pkg::HoFailed) break;
    end

    settle(longint'(dut.round) - 2);
    check_records();
    check_handover(chan, plant, cl_dumps);
    $display("checked %0d records and %0d status reads", records_checked, status_checks);

    // reported last, so that the other checks keep their place among the first errors
    if (mode_mismatches > 0) begin
      note_error($sformatf("%0d of %0d records do not show the mode in force", mode_mismatches,
                           records_checked));
    end
    // counted apart from the other sums, so that one summary stands for the whole span
    if (sb.prompt_cl_differences > 0) begin
      note_error($sformatf({"%0d dumps and write-backs between the takeover's period adjustment ",
                            "and the takeover load have prompt CL-slot sums that differ from the ",
                            "prompt's CL sequence"}, sb.prompt_cl_differences));
    end
    if (status_mismatches > 0) begin
      note_error($sformatf("CHAN_STATUS does not show the mode in force at %0d of %0d reads",
                           status_mismatches, status_checks));
    end
  endtask

  // outcome of the handover against the truth
  function automatic void check_handover(int chan, bit plant, int cl_dumps);
    hwk_model_be_pkg::hwk_ho_chan ho;
    int truth;
    int taken;
    latch_t last;
    real position;
    real error;
    ho = be.state[chan].ho;
    for (int k = 0; k < dump_infos[chan].size(); k++) begin
      hwk_model_be_pkg::dump_info_t info;
      info = dump_infos[chan][k];
      $display("L2 dump %0d: mode %0d e_p %0d e_c %0d state %0d cl %0d prompt %0d %0d", k,
               info.lock_in.mode, info.phase_err, info.code_err, info.lock_out.flags.state,
               info.lock_out.flags.code_lock, info.lock_in.prompt.i, info.lock_in.prompt.q);
    end
    if (ho.state != hwk_model_be_pkg::HoTrack) begin
      note_error($sformatf("handover ended in state %0d pass %0d", ho.state, ho.pass));
      return;
    end
    truth = true_class(sat_l2, dump_sample(chan, pass_start[ho.pass]) + sample_offset);
    if (ho.hyp != truth) begin
      note_error($sformatf("a wrong class passed verification: %0d, truth %0d", ho.hyp, truth));
    end
    if (plant) begin
      if (ho.pass != 1 || pass_hyp[0] == true_class(sat_l2, dump_sample(chan, pass_start[0])
                                                    + sample_offset)) begin
        note_error($sformatf("the planted search gave %0d and ended in pass %0d", pass_hyp[0],
                             ho.pass));
      end
    end
    $display("FIGURE handover_pass %0d, class %0d verified, pass 0 winner %0d", ho.pass, ho.hyp,
             pass_hyp[0]);

    // CL tracking after the half-cycle step
    taken = 0;
    for (int k = dump_infos[chan].size() - 1; k >= 0; k--) begin
      if (dump_infos[chan][k].lock_in.mode != ModeCl) break;
      taken++;
    end
    for (int k = dump_infos[chan].size() - taken + 1; k < dump_infos[chan].size(); k++) begin
      iq_t prompt;
      prompt = dump_infos[chan][k].lock_in.prompt;
      if (prompt.i <= 0 || dump_infos[chan][k].phase_err > 4096
          || dump_infos[chan][k].phase_err < -4096) begin
        note_error($sformatf("CL dump %0d: prompt %0d %0d, e_p %0d", k, prompt.i, prompt.q,
                             dump_infos[chan][k].phase_err));
      end
    end
    if (taken < cl_dumps) note_error($sformatf("only %0d CL dumps", taken));

    // the replica's CL period against the signal at the newest latch
    foreach (latch_log[k]) if (int'(latch_log[k].chan) == chan) last = latch_log[k];
    position = real'(last.nco.code_period) * PeriodChips + real'(last.nco.code_chip)
        + real'(last.nco.code_frac) / 4294967296.0;
    error = wrap_real(position - true_code_l2(sat_l2, longint'(last.sample) + sample_offset)
                      - PeriodChips * real'(sat_l2.cl_shift), ClChips);
    $display("CL code position error %0.4f composite chip at %0d", error, last.sample);
    if (error > 0.5 || error < -0.5) note_error($sformatf("CL code off by %0.2f chip", error));
  endfunction

  // model-only trials of the handover, with no traffic through the design
  task automatic test_trials();
    int     trials;
    int     first_seed;
    real    cn0;
    int     found;
    int     wrong;
    int     failed;
    needs_dumps = 1'b0;
    if (!$value$plusargs("trials=%d", trials)) trials = 20;
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 38.0;
    if (!$value$plusargs("periods=%d", ho_periods)) ho_periods = 4;
    first_seed = int'(seed);
    found = 0;
    wrong = 0;
    failed = 0;
    for (int trial = 0; trial < trials; trial++) begin
      int result;
      run_trial(first_seed + trial, cn0, result);
      if (result == 1) found++;
      else if (result == 2) wrong++;
      else failed++;
    end
    $display("FIGURE handover_found %0d of %0d at %0.1f dB-Hz, wrong class verified %0d",
             found, trials, cn0, wrong);
    if (wrong > 0) note_error($sformatf("%0d wrong classes passed verification", wrong));
    if (10 * found < 9 * trials) note_error($sformatf("found in %0d of %0d trials", found, trials));
  endtask

  // result: 1 found within two passes, 2 a wrong class verified, 0 not found
  task automatic run_trial(int trial_seed, real cn0, output int result);
    hwk_env_rng     source;
    hwk_env_sig_gen signal;
    hwk_env_sat     item;
    hwk_env_chan_cfg cfg;
    be_config_t     cfg_be;
    be_model_t      model_be;
    chan_model_t    model;
    model_cfg_t     mcfg;
    hwk_model_be_pkg::hwk_ho_chan ho;
    block_result_t  block_result;
    hwk_model_pkg::block_events_t events;
    sample_t        samples[256];
    logic [7:0]     l1;
    logic [7:0]     l2;
    int             dumps;
    int             cl_seen;
    longint         e0_sample[2];
    int             chan;
    int             truth;

    source = new(64'(trial_seed));
    signal = new(64'(trial_seed) * 7919 + 17);
    signal.keep_history = 1'b0;
    item = new_l2_sat(source, cn0);
    signal.add(item);
    cfg_be = new();
    model_settings(cfg_be, int'(longint'(IfL2Hz / SampleRateHz * 4294967296.0)), ho_periods);
    model_be = new(cfg_be);
    chan = NumL1Channels;
    model = new(chan);
    model_be.attach(chan, model);
    cfg = new_cm(chan, 0, 0.0);
    cfg.prn = item.prn;
    cfg.cm_reset = 32'(item.cm_reset);
    cfg.cl_reset = 32'(item.cl_reset);
    cfg.hold = 1'b0;
    cfg.coef_set = 1;
    cfg.aid_en = 1'b0;
    cfg.early_spacing = 512;
    cfg.very_early_spacing = 1024;
    stage_on_truth(cfg, item, 0, source.range(-2, 2), 0.2 * source.uniform() - 0.1,
                   int'(source.below(CmPeriodsPerCl)));
    cfg.set_code_state();
    mcfg = to_model(cfg, 1);
    model_be.install(chan, mcfg);
    ho = model_be.state[chan].ho;
    events = '{epoch_valid: 1'b0, epoch_offset: 0, snap_valid: 1'b0, snap_offset: 0};
    e0_sample = '{-1, -1};
    dumps = 0;
    cl_seen = 0;
    result = 0;

    for (longint block = 0; dumps < 100 && cl_seen < 2; block++) begin
      for (int k = 0; k < 256; k++) begin
        signal.next_pair(l1, l2);
        samples[k] = l2;
      end
      block_result = new();
      model.process_block(block, samples, events, block_result);
      foreach (block_result.entries[k]) begin
        hwk_model_be_pkg::dump_info_t info;
        epoch_fields_t fields;
        bit fields_valid;
        bit was_search;
        was_search = ho.state == hwk_model_be_pkg::HoSearch && ho.index == 0;
        model_be.process(block_result.entries[k], info, fields, fields_valid);
        if (block_result.entries[k].kind != EntryDump) continue;
        dumps++;
        if (was_search) e0_sample[ho.pass] = longint'(block_result.entries[k].sample);
        if (ho.state == hwk_model_be_pkg::HoTrack && info.lock_in.mode == ModeCl) cl_seen++;
        if (ho.state == hwk_model_be_pkg::HoFailed) cl_seen = 2;
      end
    end

    if (ho.state == hwk_model_be_pkg::HoTrack) begin
      truth = true_class(item, e0_sample[ho.pass]);
      result = (ho.hyp == truth) ? 1 : 2;
    end else begin
      truth = -1;
    end
    $display("trial %0d: state %0d pass %0d class %0d truth %0d after %0d dumps", trial_seed,
             ho.state, ho.pass, ho.hyp, truth, dumps);
  endtask

  task automatic run_test();
    case (test_name)
      "handover": test_handover();
      "trials": test_trials();
      "design_trials": test_design_trials();
      "l1_trials": test_l1_trials();
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase
  endtask
