  // out-of-line helpers as in the harness, none of them drives a DUT input
  /* verilator lint_off IMPURE */
  // satellites and channels of the design trials, one entry per pair
  hwk_env_sat      trial_l1[$];
  hwk_env_sat      trial_l2[$];
  hwk_env_chan_cfg trial_l1_cfg[$];
  hwk_env_chan_cfg trial_l2_cfg[$];
  longint          trial_status_sample[NumChannels];

  function automatic real true_code_l1(hwk_env_sat item, longint front_end_sample);
    real t;
    t = real'(front_end_sample) / SampleRateHz;
    return item.code_phase_chips + ChipRateHz * t
        + (item.doppler_hz * t + 0.5 * item.doppler_rate_hz_s * t * t) / L1CyclesPerChip;
  endfunction

  // The L1 sets are those of the closed-loop bench: a pull-in set with a second-order PLL and
  // FLL, and a third-order tracking PLL, both with a carrier-aided DLL.
  task automatic program_l1_loops();
    /*verilator no_inline_task*/
    logic [31:0] words[2][7];
    int l1_if;
    words[0] = '{(32'd10 << 16) | 32'd614, (32'd10 << 16) | 32'd199, (32'd20 << 16),
                 (32'd10 << 16) | 32'd1024, 32'd0, (32'd10 << 16) | 32'd512,
                 (32'd14 << 16) | 32'd256};
    words[1] = '{(32'd10 << 16) | 32'd492, (32'd14 << 16) | 32'd315,
                 (32'd20 << 16) | 32'd268, (32'd10 << 16), 32'd0, (32'd10 << 16) | 32'd512,
                 (32'd14 << 16) | 32'd256};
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
  endtask

  // one satellite on both bands, with its own PRN and a CL code shifted by a drawn class
  task automatic add_trial_satellite(real cn0, int prn);
    /*verilator no_inline_task*/
    hwk_env_sat l1;
    hwk_env_sat l2;
    l1 = new();
    l1.prn = prn;
    l1.doppler_hz = real'(rng.range(-3000, 3000));
    l1.code_phase_chips = real'(rng.below(CaLength * 64)) / 64.0;
    l1.carrier_phase_cycles = rng.uniform();
    l1.cn0_dbhz = cn0;
    l2 = new_l2_sat(rng, cn0);
    l2.prn = prn;
    l2.doppler_hz = l1.doppler_hz * 60.0 / 77.0;
    l2.cl_shift = int'(rng.below(CmPeriodsPerCl));
    gen.add(l1);
    gen.add(l2);
    trial_l1.push_back(l1);
    trial_l2.push_back(l2);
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

  // L1 channel i on the truth, then the aided L2 channel 20+i near the truth as after a CM search.
  // A staged pair starts both channels with no carrier, code or phase error, so only the lock
  // counts stand between the install and pass 0.
  task automatic start_trial_pair(int pair, bit staged);
    /*verilator no_inline_task*/
    hwk_env_chan_cfg l1;
    hwk_env_chan_cfg l2;
    longint round;
    longint front_end;
    real position;
    real l1_error;
    real l2_error;
    real code_error;
    int chan;

    chan = pair + 1;
    current_round(round);
    front_end = 256 * (round + 4) + sample_offset;
    l1_error = real'(rng.range(-2, 2));
    code_error = 0.1 * rng.uniform() - 0.05;
    if (staged) begin
      l1_error = 0.0;
      code_error = 0.0;
    end
    position = true_code_l1(trial_l1[pair], front_end) + code_error;
    position = position - real'(CaLength) * $floor(position / real'(CaLength));
    l1 = new_ca(chan, round + 4, trial_l1[pair].doppler_hz + l1_error, position);
    l1.prn = trial_l1[pair].prn;
    l1.early_spacing = 512;
    l1.very_early_spacing = 1024;
    l1.hold = 1'b0;
    l1.coef_set = 0;
    if (staged) stage_carrier(l1, trial_l1[pair], front_end);
    l1.set_code_state();
    start_channel(l1);
    trial_l1_cfg.push_back(l1);

    // the aiding carries 60/77 of the L1 rate, so the staged L2 rate holds only the error
    current_round(round);
    front_end = 256 * (round + 4) + sample_offset;
    l2_error = real'(rng.range(-2, 2));
    code_error = 0.2 * rng.uniform() - 0.1;
    if (staged) begin
      l2_error = 0.0;
      code_error = 0.0;
    end
    l2 = new_cm(chan + NumL1Channels, round + 4, 0.0);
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
    l2.carr_rate = int'(longint'((IfL2Hz + l2_error - l1_error * 60.0 / 77.0) / SampleRateHz
                                 * 4294967296.0));
    l2.set_code_state();
    start_channel(l2);
    trial_l2_cfg.push_back(l2);
    $display("pair %0d: %s, L1 error %0.0f Hz, %s, L2 error %0.0f Hz %0.3f chip, class shift %0d",
             pair, l1.describe(), l1_error, l2.describe(), l2_error, code_error,
             trial_l2[pair].cl_shift);
  endtask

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
  // L2 channel, and every dump, latch, status read and record is compared with the model.
  task automatic test_design_trials();
    real    cn0;
    real    ratio;
    int     pairs;
    int     cl_dumps;
    int     limit_dumps;
    int     min_found;
    int     prns[$];
    int     found;
    int     in_pass[2];
    int     wrong;
    int     failed;
    int     open;
    bit     done;
    bit     staged;
    bit     reported[NumL1Channels];
    int     traced[NumL1Channels];
    int     traced_l1[NumL1Channels];
    logic [31:0] value;

    if (!$value$plusargs("pairs=%d", pairs)) pairs = 5;
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 38.0;
    if (!$value$plusargs("periods=%d", ho_periods)) ho_periods = 4;
    if (!$value$plusargs("cl_dumps=%d", cl_dumps)) cl_dumps = 2;
    if (!$value$plusargs("dumps=%d", limit_dumps)) limit_dumps = 100;
    if (!$value$plusargs("min_found=%d", min_found)) min_found = (9 * pairs + 9) / 10;
    staged = $test$plusargs("staged");
    if (pairs < 1 || pairs > NumL1Channels - 1) fail_now($sformatf("%0d pairs", pairs));

    // a visit takes 128 cycles, so the ratio leaves 10% spare for every channel and the guide
    if (!$value$plusargs("ratio=%f", ratio)) begin
      ratio = real'(2 * pairs + 1) * 128.0 * 1.1 / 256.0;
      if (ratio < 2.0) ratio = 2.0;
    end

    for (int prn = 1; prn <= 32; prn++) prns.push_back(prn);
    prns.shuffle();
    for (int pair = 0; pair < pairs; pair++) add_trial_satellite(cn0, prns[pair]);
    sat_l2 = trial_l2[0];
    foreach (trial_status_sample[chan]) trial_status_sample[chan] = -1;

    reset_all();
    u_rf.set_ratio(ratio);
    $display("%0d pairs at %0.1f dB-Hz, V = %0d, %0.2f core cycles per sample", pairs, cn0,
             ho_periods, ratio);
    program_handover();
    program_l1_loops();
    start_guide();
    for (int pair = 0; pair < pairs; pair++) start_trial_pair(pair, staged);
    enable_epochs(256 * (longint'(trial_l2_cfg[pairs-1].start_block) + 8)
                  + longint'(rng.below(256)), EpochPeriod);

    reported = '{default: 1'b0};
    traced = '{default: 0};
    traced_l1 = '{default: 0};
    done = 1'b0;
    while (!done) begin
      wait_cycles(20000);
      keep_up();
      trace_trial_dumps(traced, traced_l1);
      host.read_value(RegMeasWr, value);
      expect_write(RegMeasRd, value, RespOkay, "MEAS_RD");
      open = 0;
      foreach (trial_l2_cfg[pair]) begin
        int chan;
        chan = int'(trial_l2_cfg[pair].chan);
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
      chan = int'(trial_l2_cfg[pair].chan);
      result = judge_trial(pair, pass, verified, truth);
      $display("trial %0d: ch%0d state %0d pass %0d class %0d truth %0d after %0d dumps", pair,
               chan, be.state[chan].ho.state, pass, verified, truth, dump_infos[chan].size());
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
