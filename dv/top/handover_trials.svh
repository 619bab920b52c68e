  // out-of-line helpers as in the harness, none of them drives a DUT input
  /* verilator lint_off IMPURE */
  // satellites and channels of the design trials, one entry per pair
  hwk_env_sat      trial_l1[$];
  hwk_env_sat      trial_l2[$];
  hwk_env_chan_cfg trial_l1_cfg[$];
  hwk_env_chan_cfg trial_l2_cfg[$];
  real             trial_l1_error[$];
  int              trial_class[$];
  bit              trial_placed[$];
  bit              trial_l1_failed[$];
  longint          trial_status_sample[NumChannels];
  int              trial_winner[NumL1Channels];
  int              trial_winner_pass[NumL1Channels];

  function automatic real true_code_l1(hwk_env_sat item, longint front_end_sample);
    real t;
    t = real'(front_end_sample) / SampleRateHz;
    return item.code_phase_chips + ChipRateHz * t
        + (item.doppler_hz * t + 0.5 * item.doppler_rate_hz_s * t * t) / L1CyclesPerChip;
  endfunction

  // The L1 sets are those of the closed-loop bench: a pull-in set with a second-order PLL and
  // FLL, and a third-order tracking PLL, both with a carrier-aided DLL. Their proportional
  // carrier gain of 0.12 per 1 ms dump becomes 2.4 per 20 ms dump, so a channel that goes on to
  // bit sync (+l1_sync) takes the L2 sets instead (0.3 per 20 ms dump), with an FLL gain of 0.16
  // per 20 ms dump in the pull-in set.
  function automatic void l1_loop_words(bit sync, output logic [31:0] words[2][7]);
    if (sync) begin
      words[0] = '{(32'd13 << 16) | 32'd492, (32'd20 << 16) | 32'd315, 32'd0,
                   (32'd15 << 16) | 32'd1024, 32'd0, (32'd13 << 16) | 32'd410,
                   (32'd20 << 16) | 32'd168};
      words[1] = '{(32'd13 << 16) | 32'd492, (32'd20 << 16) | 32'd315, 32'd0, 32'd0, 32'd0,
                   (32'd13 << 16) | 32'd410, (32'd20 << 16) | 32'd168};
      return;
    end
    words[0] = '{(32'd10 << 16) | 32'd614, (32'd10 << 16) | 32'd199, (32'd20 << 16),
                 (32'd10 << 16) | 32'd1024, 32'd0, (32'd10 << 16) | 32'd512,
                 (32'd14 << 16) | 32'd256};
    words[1] = '{(32'd10 << 16) | 32'd492, (32'd14 << 16) | 32'd315,
                 (32'd20 << 16) | 32'd268, (32'd10 << 16), 32'd0, (32'd10 << 16) | 32'd512,
                 (32'd14 << 16) | 32'd256};
  endfunction

  // the prompt shifts of the lock specification, x2 = 3 for L2 and xb = 4 for C/A after bit sync
  function automatic void l1_sync_settings(be_config_t cfg, logic [31:0] words[2][7]);
    for (int set = 0; set < 2; set++) begin
      for (int gain = 0; gain < 7; gain++) cfg.coef[set][gain] = words[set][gain];
    end
    cfg.l1_if_rate = int'(longint'(IfL1Hz / SampleRateHz * 4294967296.0));
    cfg.iq_extra_l2 = 3;
    cfg.iq_extra_bit = 4;
  endfunction

  task automatic program_l1_loops(bit sync);
    /*verilator no_inline_task*/
    logic [31:0] words[2][7];
    int l1_if;
    l1_loop_words(sync, words);
    l1_if = int'(longint'(IfL1Hz / SampleRateHz * 4294967296.0));
    expect_write(RegL1IfRate, l1_if, RespOkay, "L1_IF_RATE");
    be_cfg.l1_if_rate = l1_if;
    for (int set = 0; set < 2; set++) begin
      for (int gain = 0; gain < 7; gain++) begin
        expect_write(RegCoefC1 + 16'(32 * set + 4 * gain), words[set][gain], RespOkay,
                     $sformatf("COEF set %0d gain %0d", set, gain));
        be_cfg.coef[set][gain] = words[set][gain];
      end
    end
    if (sync) begin
      expect_write(RegLockIqExtra, (32'd4 << 8) | 32'd3, RespOkay, "LOCK_IQ_EXTRA");
      be_cfg.iq_extra_l2 = 3;
      be_cfg.iq_extra_bit = 4;
    end
  endtask

  // C/A signal of a trial, with a sign change at every bit edge when it is to reach bit sync
  function automatic hwk_env_sat new_trial_l1(real cn0, int prn, bit sync);
    hwk_env_sat item;
    item = new();
    item.prn = prn;
    item.doppler_hz = real'(rng.range(-3000, 3000));
    item.code_phase_chips = real'(rng.below(CaLength * 64)) / 64.0;
    item.carrier_phase_cycles = rng.uniform();
    item.cn0_dbhz = cn0;
    if (sync) begin
      item.with_data = 1'b1;
      item.nav_bits = new[2];
      item.nav_bits[0] = 1'b0;
      item.nav_bits[1] = 1'b1;
    end
    return item;
  endfunction

  // one satellite on both bands, with its own PRN and the true class that the seed draws
  task automatic add_trial_satellite(real cn0, int prn, bit sync);
    /*verilator no_inline_task*/
    hwk_env_sat l1;
    hwk_env_sat l2;
    l1 = new_trial_l1(cn0, prn, sync);
    l2 = new_l2_sat(rng, cn0);
    l2.prn = prn;
    l2.doppler_hz = l1.doppler_hz * 60.0 / 77.0;
    l2.cl_shift = int'(rng.below(CmPeriodsPerCl));
    gen.add(l1);
    gen.add(l2);
    $display("pair %0d: PRN %0d, L1 Doppler %0.0f Hz, L2 Doppler %0.3f Hz, true class %0d",
             trial_l1.size(), prn, l1.doppler_hz, l2.doppler_hz, l2.cl_shift);
    trial_l1.push_back(l1);
    trial_l2.push_back(l2);
    trial_class.push_back(l2.cl_shift);
    trial_placed.push_back(1'b0);
    trial_l1_failed.push_back(1'b0);
  endtask

  // replica carrier phase that matches the signal at a front-end sample
  function automatic void stage_carrier(hwk_env_chan_cfg cfg, hwk_env_sat item,
                                        longint front_end_sample);
    real t;
    real phase;
    t = real'(front_end_sample) / SampleRateHz;
    phase = item.carrier_phase_cycles + ((item.l2 ? IfL2Hz : IfL1Hz) + item.doppler_hz) * t;
    phase = phase - 4294967296.0 * $floor(phase / 4294967296.0);
    cfg.carr_int = int'(longint'($floor(phase)));
    cfg.carr_frac = int'(longint'((phase - $floor(phase)) * 4294967296.0));
  endfunction

  // L1 channel i + 1 on the truth, and later the aided L2 channel 21 + i near the truth as after
  // a CM search. A staged pair starts both channels with no carrier, code or phase error, so only
  // the lock counts stand between the install and pass 0.
  task automatic start_trial_l1(int pair, bit staged);
    /*verilator no_inline_task*/
    hwk_env_chan_cfg l1;
    longint round;
    longint front_end;
    real position;
    real code_error;

    current_round(round);
    front_end = 256 * (round + 4) + sample_offset;
    trial_l1_error.push_back(real'(rng.range(-2, 2)));
    code_error = 0.1 * rng.uniform() - 0.05;
    if (staged) begin
      trial_l1_error[pair] = 0.0;
      code_error = 0.0;
    end
    position = true_code_l1(trial_l1[pair], front_end) + code_error;
    position = position - real'(CaLength) * $floor(position / real'(CaLength));
    l1 = new_ca(pair + 1, round + 4, trial_l1[pair].doppler_hz + trial_l1_error[pair], position);
    l1.prn = trial_l1[pair].prn;
    l1.early_spacing = 512;
    l1.very_early_spacing = 1024;
    l1.hold = 1'b0;
    l1.coef_set = 0;
    if (staged) stage_carrier(l1, trial_l1[pair], front_end);
    l1.set_code_state();
    start_channel(l1);
    trial_l1_cfg.push_back(l1);
    $display("pair %0d: %s, L1 error %0.0f Hz %0.3f chip", pair, l1.describe(),
             trial_l1_error[pair], code_error);
  endtask

  // the aiding carries 60/77 of the L1 rate, so the staged L2 rate holds only the error
  task automatic start_trial_l2(int pair, bit staged);
    /*verilator no_inline_task*/
    hwk_env_chan_cfg l2;
    longint round;
    longint front_end;
    real l2_error;
    real code_error;

    current_round(round);
    front_end = 256 * (round + 4) + sample_offset;
    l2_error = real'(rng.range(-2, 2));
    code_error = 0.2 * rng.uniform() - 0.1;
    if (staged) begin
      l2_error = 0.0;
      code_error = 0.0;
    end
    l2 = new_cm(pair + 1 + NumL1Channels, round + 4, 0.0);
    l2.prn = trial_l2[pair].prn;
    l2.cm_reset = 32'(trial_l2[pair].cm_reset);
    l2.cl_reset = 32'(trial_l2[pair].cl_reset);
    l2.early_spacing = 512;
    l2.very_early_spacing = 1024;
    l2.hold = 1'b0;
    l2.coef_set = 1;
    stage_on_truth(l2, trial_l2[pair], front_end, l2_error, code_error,
                   int'(rng.below(CmPeriodsPerCl)));
    if (staged) stage_carrier(l2, trial_l2[pair], front_end);
    l2.aid_en = 1'b1;
    l2.carr_rate = int'(longint'((IfL2Hz + l2_error - trial_l1_error[pair] * 60.0 / 77.0)
                                 / SampleRateHz * 4294967296.0));
    l2.set_code_state();
    start_channel(l2);
    trial_l2_cfg[pair] = l2;
    $display("pair %0d: %s, L2 error %0.0f Hz %0.3f chip", pair, l2.describe(), l2_error,
             code_error);
  endtask

  // Bit sync and PLL on the newest dumps of a pair's L1 channel, the first dump after the
  // alignment excluded because its integration is irregular
  function automatic bit l1_ready(int pair, int need);
    int chan;
    int count;
    chan = int'(trial_l1_cfg[pair].chan);
    count = 0;
    for (int k = dump_infos[chan].size() - 1; k >= 0; k--) begin
      if (!dump_infos[chan][k].lock_out.flags.bit_sync
          || dump_infos[chan][k].lock_out.flags.state != LockPll) break;
      count++;
    end
    return count > need;
  endfunction

  // The true class is set when pass 0 starts, by moving the signal's CL code by whole CM
  // periods. Only the CL chips change, and nothing before E0 uses them.
  function automatic void place_trial_class(int pair);
    int chan;
    longint front_end;
    real period_samples;
    int class_now;
    chan = int'(trial_l2_cfg[pair].chan);
    front_end = dump_sample(chan, dump_infos[chan].size() - 1) + sample_offset;
    period_samples = PeriodChips * 4294967296.0 / real'(chans_newest_code_rate(chan));
    if (longint'(gen.hist_l2.size()) >= front_end + longint'(period_samples) - 4096) begin
      note_error($sformatf("pair %0d: the signal has already passed E0 when pass 0 starts",
                           pair));
    end
    trial_l2[pair].cl_shift = 0;
    class_now = true_class(trial_l2[pair], front_end + longint'(period_samples));
    trial_l2[pair].cl_shift = (trial_class[pair] - class_now + CmPeriodsPerCl) % CmPeriodsPerCl;
    trial_placed[pair] = 1'b1;
    $display("pair %0d: pass 0 starts at %0d, true class at E0 set to %0d", pair,
             front_end - sample_offset, trial_class[pair]);
  endfunction

  // HO_STATUS and CHAN_STATUS of one L2 channel, half a period after its newest dump
  task automatic check_trial_status(int chan);
    /*verilator no_inline_task*/
    longint last;
    logic [31:0] want;
    logic [31:0] value;
    hwk_model_be_pkg::dump_info_t info;
    ho_report_t report;
    chan_mode_e mode;
    if (dump_infos[chan].size() == 0) return;
    info = dump_infos[chan][$];
    last = 256 * longint'(info.lock_in.block) + longint'(info.lock_in.offset);
    if (last == trial_status_sample[chan]) return;
    if (longint'(dut.sample_index) < last + 100000 || longint'(dut.sample_index) > last + 220000)
      return;
    trial_status_sample[chan] = last;
    report = be.state[chan].ho.report();
    want = 32'({report.hyp, 4'd0, report.pass, report.state});
    expect_read(RegHoStatus + 16'(4 * (chan - NumL1Channels)), 32'h0000_7F0F, want, RespOkay,
                $sformatf("HO_STATUS ch%0d", chan));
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

  // CL-mode dumps at the end of a channel's dump list
  function automatic int trailing_cl_dumps(int chan);
    int count;
    count = 0;
    for (int k = dump_infos[chan].size() - 1; k >= 0; k--) begin
      if (dump_infos[chan][k].lock_in.mode != ModeCl) break;
      count++;
    end
    return count;
  endfunction

  function automatic bit trial_finished(int chan, int cl_dumps, int limit_dumps);
    hwk_model_be_pkg::hwk_ho_chan ho;
    ho = be.state[chan].ho;
    if (ho.state == hwk_model_be_pkg::HoFailed) return 1'b1;
    if (ho.state == hwk_model_be_pkg::HoTrack && trailing_cl_dumps(chan) >= cl_dumps) return 1'b1;
    return dump_infos[chan].size() >= limit_dumps;
  endfunction

  // A pass starts at its reference epoch E0, the first dump in CL search mode after a dump in
  // another mode. A loss of lock starts the same pass again, so the verified pass is the last
  // search run, and run counts every run from the first.
  function automatic longint search_start(int chan, int run);
    int found;
    longint start;
    found = -1;
    start = -1;
    for (int k = 0; k < dump_infos[chan].size(); k++) begin
      bit search;
      bit previous;
      search = dump_infos[chan][k].lock_in.mode == ModeClSearch;
      previous = k > 0 && dump_infos[chan][k-1].lock_in.mode == ModeClSearch;
      if (search && !previous) begin
        found++;
        start = dump_sample(chan, k);
        if (found == run) return start;
      end
    end
    return (run < 0) ? start : -1;
  endfunction

  // result: 1 true class verified, 2 a wrong class verified, 0 nothing verified
  function automatic int judge_trial(int pair, output int pass, output int verified,
                                     output int truth);
    int chan;
    longint reference;
    hwk_model_be_pkg::hwk_ho_chan ho;
    chan = int'(trial_l2_cfg[pair].chan);
    ho = be.state[chan].ho;
    pass = int'(ho.pass);
    verified = -1;
    truth = -1;
    for (int run = 0; search_start(chan, run) >= 0; run++) begin
      reference = search_start(chan, run);
      $display("pair %0d search run %0d: E0 at %0d, true class %0d", pair, run, reference,
               true_class(trial_l2[pair], reference + sample_offset));
    end
    if (ho.state != hwk_model_be_pkg::HoTakeover && ho.state != hwk_model_be_pkg::HoTrack) begin
      return 0;
    end
    reference = search_start(chan, -1);
    if (reference < 0) return 0;
    verified = ho.hyp;
    truth = true_class(trial_l2[pair], reference + sample_offset);
    return (verified == truth) ? 1 : 2;
  endfunction

  // Each pass's winner is logged when verification starts, with its metric, the runner-up's
  // and the true class, and again when verification ends, so that a true class that
  // verification rejected can be told from a wrong class that it caught.
  function automatic void log_trial_passes();
    /*verilator no_inline_task*/
    foreach (trial_l2_cfg[pair]) begin
      int chan;
      int truth;
      string verdict;
      hwk_model_be_pkg::hwk_ho_chan ho;
      if (trial_l2_cfg[pair] == null) continue;
      chan = int'(trial_l2_cfg[pair].chan);
      ho = be.state[chan].ho;

      // winner of the search
      if (ho.state == hwk_model_be_pkg::HoVerify && trial_winner[pair] < 0) begin
        trial_winner[pair] = ho.hyp;
        trial_winner_pass[pair] = int'(ho.pass);
        truth = true_class(trial_l2[pair], search_start(chan, -1) + sample_offset);
        $display("pair %0d pass %0d: class %0d won with metric %0d, runner-up %0d, true class %0d",
                 pair, ho.pass, ho.hyp, ho.best, ho.runner, truth);
        continue;
      end

      // end of its verification
      if (trial_winner[pair] < 0 || ho.state == hwk_model_be_pkg::HoVerify) continue;
      if (ho.state == hwk_model_be_pkg::HoTakeover || ho.state == hwk_model_be_pkg::HoTrack) begin
        verdict = "verified";
      end else if (ho.state == hwk_model_be_pkg::HoIdle) begin
        verdict = "left by a loss of lock before its verification ended";
      end else begin
        verdict = "rejected by verification";
      end
      $display("pair %0d pass %0d: class %0d %s", pair, trial_winner_pass[pair],
               trial_winner[pair], verdict);
      trial_winner[pair] = -1;
    end
  endfunction

  // CL tracking after the half-cycle step, and the CL code against the signal at the newest latch
  function automatic void check_trial_cl(int pair);
    int chan;
    int taken;
    bit found;
    latch_t last;
    real position;
    real error;
    chan = int'(trial_l2_cfg[pair].chan);
    taken = trailing_cl_dumps(chan);
    for (int k = dump_infos[chan].size() - taken + 1; k < dump_infos[chan].size(); k++) begin
      iq_t prompt;
      prompt = dump_infos[chan][k].lock_in.prompt;
      if (prompt.i <= 0 || dump_infos[chan][k].phase_err > 4096
          || dump_infos[chan][k].phase_err < -4096) begin
        note_error($sformatf("pair %0d CL dump %0d: prompt %0d %0d, e_p %0d", pair, k, prompt.i,
                             prompt.q, dump_infos[chan][k].phase_err));
      end
    end
    found = 1'b0;
    foreach (latch_log[k]) begin
      if (int'(latch_log[k].chan) == chan) begin
        last  = latch_log[k];
        found = 1'b1;
      end
    end
    if (!found || taken == 0) return;
    position = real'(last.nco.code_period) * PeriodChips + real'(last.nco.code_chip)
        + real'(last.nco.code_frac) / 4294967296.0;
    error = wrap_real(position - true_code_l2(trial_l2[pair], longint'(last.sample)
                                              + sample_offset)
                      - PeriodChips * real'(trial_l2[pair].cl_shift), ClChips);
    $display("pair %0d: CL code position error %0.4f composite chip at %0d", pair, error,
             last.sample);
    if (error > 0.5 || error < -0.5) begin
      note_error($sformatf("pair %0d: CL code off by %0.2f chip", pair, error));
    end
  endfunction

  // +trace_l2 prints every model dump of each L2 channel with its lock output, and +trace_l1
  // every dump of each L1 channel with its carrier rate and the true Doppler
  function automatic void trace_trial_dumps(ref int traced[NumL1Channels],
                                            ref int traced_l1[NumL1Channels]);
    /*verilator no_inline_task*/
    if ($test$plusargs("trace_l1")) begin
      foreach (trial_l1_cfg[pair]) begin
        int chan;
        chan = int'(trial_l1_cfg[pair].chan);
        for (; traced_l1[pair] < dump_infos[chan].size(); traced_l1[pair]++) begin
          hwk_model_be_pkg::dump_info_t info;
          real seconds;
          info = dump_infos[chan][traced_l1[pair]];
          seconds = real'(256 * longint'(info.effective_block) + sample_offset) / SampleRateHz;
          $display("%s doppler %0.2f Hz, true %0.2f Hz", $sformatf(
                   "pair %0d L1 dump %0d block %0d: e_p %0d e_f %0d state %0d pl %0d cl %0d bs %0d cn0 %0.2f",
                   pair, traced_l1[pair], info.effective_block, info.phase_err, info.freq_err,
                   info.lock_out.flags.state, info.lock_out.flags.phase_lock,
                   info.lock_out.flags.code_lock, info.lock_out.flags.bit_sync,
                   real'(info.lock_out.cn0) / 256.0),
                   real'(info.rates.carr_rate) * SampleRateHz / 4294967296.0 - IfL1Hz,
                   trial_l1[pair].doppler_hz + trial_l1[pair].doppler_rate_hz_s * seconds);
        end
      end
    end
    if (!$test$plusargs("trace_l2")) return;
    foreach (trial_l2_cfg[pair]) begin
      int chan;
      if (trial_l2_cfg[pair] == null) continue;
      chan = int'(trial_l2_cfg[pair].chan);
      for (; traced[pair] < dump_infos[chan].size(); traced[pair]++) begin
        hwk_model_be_pkg::dump_info_t info;
        info = dump_infos[chan][traced[pair]];
        $display("%s prompt %0d %0d, handover %0d pass %0d", $sformatf(
                 "pair %0d dump %0d block %0d mode %0d: e_p %0d e_c %0d state %0d pl %0d cl %0d cn0 %0.2f",
                 pair, traced[pair], info.effective_block, info.lock_in.mode, info.phase_err,
                 info.code_err, info.lock_out.flags.state, info.lock_out.flags.phase_lock,
                 info.lock_out.flags.code_lock, real'(info.lock_out.cn0) / 256.0),
                 info.lock_in.prompt.i, info.lock_in.prompt.q, be.state[chan].ho.state,
                 be.state[chan].ho.pass);
      end
    end
  endfunction

  // Several satellites hand over at once through the top, each with an L1 channel and an aided
  // L2 channel, and every dump, write-back, latch, status read and record is compared with the
  // model.
  task automatic test_design_trials();
    real    cn0;
    real    ratio;
    int     pairs;
    int     only;
    int     cl_dumps;
    int     limit_dumps;
    int     l1_need;
    int     l1_limit;
    int     min_found;
    int     prns[$];
    int     found;
    int     in_pass[2];
    int     wrong;
    int     failed;
    int     open;
    bit     done;
    bit     staged;
    bit     sync;
    bit     reported[NumL1Channels];
    int     traced[NumL1Channels];
    int     traced_l1[NumL1Channels];
    logic [31:0] value;

    if (!$value$plusargs("pairs=%d", pairs)) pairs = 5;
    if (!$value$plusargs("pair=%d", only)) only = -1;
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 38.0;
    if (!$value$plusargs("periods=%d", ho_periods)) ho_periods = 4;
    if (!$value$plusargs("cl_dumps=%d", cl_dumps)) cl_dumps = 2;
    if (!$value$plusargs("dumps=%d", limit_dumps)) limit_dumps = 100;
    if (!$value$plusargs("l1_ready=%d", l1_need)) l1_need = 5;
    if (!$value$plusargs("l1_dumps=%d", l1_limit)) l1_limit = 3000;
    staged = $test$plusargs("staged");
    sync = $test$plusargs("l1_sync");
    if (pairs < 1 || pairs > NumL1Channels - 1) fail_now($sformatf("%0d pairs", pairs));
    if (only >= pairs) fail_now($sformatf("pair %0d of %0d", only, pairs));

    // PRNs from the seed, because shuffle() follows the simulator's own seed
    for (int prn = 1; prn <= 32; prn++) prns.push_back(prn);
    for (int k = prns.size() - 1; k > 0; k--) begin
      int other;
      int swap;
      other = int'(rng.below(k + 1));
      swap = prns[k];
      prns[k] = prns[other];
      prns[other] = swap;
    end
    for (int pair = 0; pair < pairs; pair++) add_trial_satellite(cn0, prns[pair], sync);

    // one pair of a larger run, with the other satellites left in the signal
    if (only >= 0) begin
      trial_l1 = '{trial_l1[only]};
      trial_l2 = '{trial_l2[only]};
      trial_class = '{trial_class[only]};
      trial_placed = '{1'b0};
      trial_l1_failed = '{1'b0};
      pairs = 1;
      $display("running pair %0d alone", only);
    end
    if (!$value$plusargs("min_found=%d", min_found)) min_found = (9 * pairs + 9) / 10;
    sat_l2 = trial_l2[0];
    foreach (trial_status_sample[chan]) trial_status_sample[chan] = -1;

    // a visit takes 128 cycles, so the ratio leaves 10% spare for every channel and the guide
    if (!$value$plusargs("ratio=%f", ratio)) begin
      ratio = real'(2 * pairs + 1) * 128.0 * 1.1 / 256.0;
      if (ratio < 2.0) ratio = 2.0;
    end

    reset_all();
    u_rf.set_ratio(ratio);
    $display("%0d pairs at %0.1f dB-Hz, V = %0d, %0.2f core cycles per sample", pairs, cn0,
             ho_periods, ratio);
    program_handover();
    program_l1_loops(sync);
    start_guide();
    for (int pair = 0; pair < pairs; pair++) begin
      trial_l2_cfg.push_back(null);
      start_trial_l1(pair, staged);
    end
    if (!sync) begin
      for (int pair = 0; pair < pairs; pair++) start_trial_l2(pair, staged);
      enable_epochs(256 * (longint'(trial_l2_cfg[pairs-1].start_block) + 8)
                    + longint'(rng.below(256)), EpochPeriod);
    end else begin
      enable_epochs(256 * (longint'(trial_l1_cfg[pairs-1].start_block) + 8)
                    + longint'(rng.below(256)), EpochPeriod);
    end

    reported = '{default: 1'b0};
    trial_winner = '{default: -1};
    traced = '{default: 0};
    traced_l1 = '{default: 0};
    done = 1'b0;
    while (!done) begin
      wait_cycles(20000);
      keep_up();
      trace_trial_dumps(traced, traced_l1);
      log_trial_passes();
      host.read_value(RegMeasWr, value);
      expect_write(RegMeasRd, value, RespOkay, "MEAS_RD");
      open = 0;
      foreach (trial_l2_cfg[pair]) begin
        int chan;
        hwk_model_be_pkg::hwk_ho_chan ho;

        // L2 waits for bit sync and PLL on L1
        if (trial_l2_cfg[pair] == null) begin
          int l1_chan;
          if (trial_l1_failed[pair]) continue;
          l1_chan = int'(trial_l1_cfg[pair].chan);
          if (l1_ready(pair, l1_need)) begin
            $display("[%0t] pair %0d: L1 in PLL with bit sync after %0d dumps at sample %0d",
                     $time, pair, dump_infos[l1_chan].size(), dut.sample_index);
            start_trial_l2(pair, staged);
          end else if (dump_infos[l1_chan].size() >= l1_limit) begin
            $display("[%0t] trial %0d done: L1 without bit sync and PLL after %0d dumps", $time,
                     pair, dump_infos[l1_chan].size());
            trial_l1_failed[pair] = 1'b1;
            reported[pair] = 1'b1;
            continue;
          end
          open++;
          continue;
        end

        chan = int'(trial_l2_cfg[pair].chan);
        ho = be.state[chan].ho;
        if (!trial_placed[pair] && ho.state == hwk_model_be_pkg::HoSearch && ho.index == 0
            && ho.pass == 0) begin
          place_trial_class(pair);
        end
        check_trial_status(chan);
        if (!trial_finished(chan, cl_dumps, limit_dumps)) open++;
        else if (!reported[pair]) begin
          int pass;
          int verified;
          int truth;
          void'(judge_trial(pair, pass, verified, truth));
          $display("[%0t] trial %0d done at sample %0d: state %0d pass %0d class %0d truth %0d",
                   $time, pair, dut.sample_index, be.state[chan].ho.state, pass, verified,
                   truth);
          reported[pair] = 1'b1;
        end
      end
      step_name = $sformatf("%0d of %0d trials open", open, pairs);
      done = open == 0;
    end

    settle(longint'(dut.round) - 2);
    foreach (trial_l1_cfg[pair]) begin
      l2_cfg = trial_l1_cfg[pair];
      check_records();
      if (trial_l2_cfg[pair] == null) continue;
      l2_cfg = trial_l2_cfg[pair];
      check_records();
    end
    $display("checked %0d records and %0d status reads", records_checked, status_checks);

    found = 0;
    in_pass = '{0, 0};
    wrong = 0;
    failed = 0;
    foreach (trial_l2_cfg[pair]) begin
      int result;
      int pass;
      int verified;
      int truth;
      int chan;
      if (trial_l2_cfg[pair] == null) begin
        $display("trial %0d: PRN %0d, L2 not started, L1 without bit sync and PLL", pair,
                 trial_l1[pair].prn);
        continue;
      end
      chan = int'(trial_l2_cfg[pair].chan);
      result = judge_trial(pair, pass, verified, truth);
      $display("trial %0d: PRN %0d ch%0d state %0d pass %0d class %0d truth %0d after %0d dumps",
               pair, trial_l1[pair].prn, chan, be.state[chan].ho.state, pass, verified, truth,
               dump_infos[chan].size());
      if (result == 1) begin
        found++;
        in_pass[pass]++;
        check_trial_cl(pair);
      end else if (result == 2) begin
        wrong++;
        note_error($sformatf("pair %0d: a wrong class passed verification: %0d, truth %0d",
                             pair, verified, truth));
      end else if (be.state[chan].ho.state == hwk_model_be_pkg::HoFailed) begin
        failed++;
      end
    end
    // one literal, because Verilator prints a concatenated format as a number
    $display("FIGURE design_handover_found %0d of %0d at %0.1f dB-Hz (pass 0 %0d, pass 1 %0d), wrong class verified %0d, failed %0d",
             found, pairs, cn0, in_pass[0], in_pass[1], wrong, failed);
    if (found < min_found) note_error($sformatf("found in %0d of %0d trials", found, pairs));

    // reported last, as in the single handover
    if (mode_mismatches > 0) begin
      note_error($sformatf("%0d of %0d records do not show the mode in force", mode_mismatches,
                           records_checked));
    end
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

  // L1 pull-in to bit sync and PLL on the two models alone, with the settings of +l1_sync
  task automatic test_l1_trials();
    int  trials;
    int  first_seed;
    int  ready;
    int  held;
    real cn0;
    if (!$value$plusargs("trials=%d", trials)) trials = 20;
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 38.0;
    first_seed = int'(seed);
    ready = 0;
    held = 0;
    for (int trial = 0; trial < trials; trial++) begin
      bit trial_ready;
      bit trial_held;
      run_l1_trial(first_seed + trial, cn0, trial_ready, trial_held);
      ready += int'(trial_ready);
      held += int'(trial_held);
    end
    $display("FIGURE l1_sync_ready %0d of %0d at %0.1f dB-Hz, PLL held after it %0d", ready,
             trials, cn0, held);
    if (ready < trials || held < ready) begin
      note_error($sformatf("%0d of %0d L1 channels ready, %0d held PLL", ready, trials, held));
    end
  endtask

  // One staged C/A channel from block 0. Ready is bit sync with 5 more dumps in PLL, and the
  // next 60 dumps (the length of two passes) measure the rate error that the aiding hands to L2.
  task automatic run_l1_trial(int trial_seed, real cn0, output bit ready, output bit held);
    hwk_env_sig_gen  signal;
    hwk_env_sat      item;
    hwk_env_chan_cfg cfg;
    be_config_t      cfg_be;
    be_model_t       model_be;
    chan_model_t     model;
    block_result_t   block_result;
    hwk_model_pkg::block_events_t events;
    sample_t         samples[256];
    logic [31:0]     words[2][7];
    logic [7:0]      l1;
    logic [7:0]      l2;
    int              chan;
    int              dumps;
    int              watched;
    int              out_of_pll;
    int              first_lock;
    int              sync_dump;
    int              ready_dump;
    int              run;
    real             error_sum;
    real             error_worst;
    real             prompt_1ms;
    real             prompt_20ms;
    int              count_1ms;
    longint          ready_sample;

    rng = new(64'(trial_seed));
    signal = new(64'(trial_seed) * 7919 + 17);
    signal.keep_history = 1'b0;
    item = new_trial_l1(cn0, 1 + int'(rng.below(32)), 1'b1);
    signal.add(item);
    cfg_be = new();
    model_settings(cfg_be, int'(longint'(IfL2Hz / SampleRateHz * 4294967296.0)), 4);
    l1_loop_words(1'b1, words);
    l1_sync_settings(cfg_be, words);
    model_be = new(cfg_be);
    chan = 1;
    model = new(chan);
    model_be.attach(chan, model);
    cfg = new_ca(chan, 0, item.doppler_hz, item.code_phase_chips);
    cfg.prn = item.prn;
    cfg.early_spacing = 512;
    cfg.very_early_spacing = 1024;
    cfg.hold = 1'b0;
    cfg.coef_set = 0;
    stage_carrier(cfg, item, 0);
    cfg.set_code_state();
    model_be.install(chan, to_model(cfg, 1));
    events = '{epoch_valid: 1'b0, epoch_offset: 0, snap_valid: 1'b0, snap_offset: 0};

    dumps = 0;
    watched = 0;
    out_of_pll = 0;
    first_lock = -1;
    sync_dump = -1;
    ready_dump = -1;
    run = 0;
    error_sum = 0.0;
    error_worst = 0.0;
    prompt_1ms = 0.0;
    prompt_20ms = 0.0;
    count_1ms = 0;
    ready_sample = -1;
    ready = 1'b0;
    for (longint block = 0; dumps < 3000 && watched < 60; block++) begin
      for (int k = 0; k < 256; k++) begin
        signal.next_pair(l1, l2);
        samples[k] = l1;
      end
      block_result = new();
      model.process_block(block, samples, events, block_result);
      foreach (block_result.entries[k]) begin
        hwk_model_be_pkg::dump_info_t info;
        epoch_fields_t fields;
        bit fields_valid;
        real error_hz;
        real magnitude;
        model_be.process(block_result.entries[k], info, fields, fields_valid);
        if (block_result.entries[k].kind != EntryDump) continue;
        dumps++;
        magnitude = $sqrt(real'(info.lock_in.prompt.i) ** 2 + real'(info.lock_in.prompt.q) ** 2);
        if (first_lock < 0 && info.lock_out.flags.code_lock) first_lock = dumps;
        if (sync_dump < 0 && info.lock_out.flags.bit_sync) sync_dump = dumps;
        if (sync_dump < 0) begin
          prompt_1ms += magnitude;
          count_1ms++;
        end
        run = (info.lock_out.flags.bit_sync && info.lock_out.flags.state == LockPll) ? run + 1 : 0;
        if (!ready) begin
          if (run > 5) begin
            ready = 1'b1;
            ready_dump = dumps;
            ready_sample = longint'(block_result.entries[k].sample);
          end
          continue;
        end
        watched++;
        prompt_20ms += magnitude;
        if (info.lock_out.flags.state != LockPll) out_of_pll++;
        error_hz = real'(info.rates.carr_rate) * SampleRateHz / 4294967296.0 - IfL1Hz
            - item.doppler_hz;
        error_sum += error_hz * error_hz;
        if (error_hz > error_worst || -error_hz > error_worst)
          error_worst = (error_hz < 0.0) ? -error_hz : error_hz;
      end
    end
    held = ready && out_of_pll == 0;
    $display("%s, out of PLL %0d of %0d, rate error %0.3f Hz rms %0.3f Hz worst, L2 aiding %0.4f cycle per dump worst, prompt %0.0f at 1 ms %0.0f at 20 ms",
             $sformatf("l1 trial %0d: PRN %0d Doppler %0.0f Hz, code lock at dump %0d, bit sync at %0d, ready at %0d (%0.3f s)",
                       trial_seed, item.prn, item.doppler_hz, first_lock, sync_dump, ready_dump,
                       real'(ready_sample) / SampleRateHz),
             out_of_pll, watched, (watched > 0) ? $sqrt(error_sum / real'(watched)) : 0.0,
             error_worst, error_worst * 60.0 / 77.0 * 0.02,
             (count_1ms > 0) ? prompt_1ms / real'(count_1ms) : 0.0,
             (watched > 0) ? prompt_20ms / real'(watched) : 0.0);
  endtask
