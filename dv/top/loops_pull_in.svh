  // Aided CM pull-in of several pairs at once, or CL with +cl. Every L1 channel tracks the same
  // satellite, and L2 channel k starts with its own carrier phase against the truth and a common
  // carrier error.
  task automatic test_l2_pull_in();
    int              phases;
    int              first;
    int              pairs;
    int              dumps;
    int              pll_limit;
    int              offset_mhz;
    real             offset_hz;
    real             ratio;
    longint          round;
    longint          start;
    longint          limit;
    longint          end_block;
    bit              all_locked;
    chan_mode_e      mode;
    string           figure;
    int              l1_chans[$];
    hwk_env_chan_cfg l2_cfgs[$];
    record_words_t   words;
    if (!$value$plusargs("phases=%d", phases)) phases = 8;
    if (!$value$plusargs("first=%d", first)) first = 0;
    if (!$value$plusargs("pairs=%d", pairs)) pairs = phases - first;
    if (!$value$plusargs("dumps=%d", dumps)) dumps = 12;
    if (!$value$plusargs("pll_limit=%d", pll_limit)) pll_limit = 10;
    if (!$value$plusargs("offset_mhz=%d", offset_mhz)) offset_mhz = 1000;
    offset_hz = real'(offset_mhz) / 1000.0;
    mode = ModeCm;
    figure = "l2_pull_in";
    if ($test$plusargs("cl")) begin
      mode = ModeCl;
      figure = "l2_pull_in_cl";
    end

    // a visit takes 128 cycles, so the ratio leaves 10% spare for every channel and the guide
    if (!$value$plusargs("ratio=%f", ratio)) begin
      ratio = real'(2 * pairs + 1) * 128.0 * 1.1 / 256.0;
      if (ratio < 4.0) ratio = 4.0;
    end
    u_rf.set_ratio(ratio);
    sat = new_sat(50.0);
    sat_l2 = new_l2_sat(sat);
    gen.add(sat);
    gen.add(sat_l2);
    reset_all();
    program_loops(2, 4, 255, 1, 20);
    program_l2_loops();
    program_l2_pull_in();
    if (mode == ModeCl) program_l2_cl_pull_in();

    // L1 channels after the guide, all on the same signal
    start_tracking(5.0, 0.05);
    l1_chans.push_back(int'(track_cfg.chan));
    // staging takes about a round per channel
    current_round(round);
    start = round + 4 + 2 * pairs;
    for (int k = 1; k < pairs; k++) begin
      hwk_env_chan_cfg cfg;
      real position;
      position = true_code(256 * start) + 0.05;
      position = position - real'(CaLength) * $floor(position / real'(CaLength));
      cfg = new_ca((int'(track_cfg.chan) + 1 + k) % NumL1Channels, start,
                   true_doppler(256 * start) + 5.0, position);
      cfg.prn = sat.prn;
      cfg.early_spacing = 512;
      cfg.very_early_spacing = 1024;
      cfg.hold = 1'b0;
      cfg.coef_set = 0;
      cfg.set_code_state();
      start_channel(cfg);
      l1_chans.push_back(int'(cfg.chan));
    end

    // every L1 channel three dumps in PLL
    step_name = "waiting for L1 PLL";
    limit = longint'(track_cfg.start_block) + 64 * 200;
    all_locked = 1'b0;
    while (!all_locked && longint'(dut.round) < limit) begin
      wait_cycles(4096);
      keep_up();
      all_locked = 1'b1;
      foreach (l1_chans[k]) begin
        int size;
        size = dump_infos[l1_chans[k]].size();
        if (size < 3) all_locked = 1'b0;
        else for (int back = 1; back <= 3; back++) begin
          if (dump_infos[l1_chans[k]][size - back].lock_out.flags.state != LockPll) begin
            all_locked = 1'b0;
          end
        end
      end
    end
    if (!all_locked) begin
      note_error("not every L1 channel in PLL");
      return;
    end

    // one start block for every L2 channel, phase k/n with the upper half moved by 1/(2n)
    current_round(round);
    start = round + 4 + 2 * pairs;
    foreach (l1_chans[k]) begin
      int  index;
      real phase;
      index = first + k;
      phase = real'(index) / real'(phases);
      if (2 * index >= phases) phase += 0.5 / real'(phases);
      start_l2(l1_chans[k] + NumL1Channels, start, mode, 1'b1, offset_hz, 0.2, phase);
      l2_cfgs.push_back(l2_cfg);
    end
    end_block = start + 64 * 20 * dumps + 64;
    run_until(end_block);
    settle(end_block);
    check_records(words);

    foreach (l1_chans[k]) begin
      int  chan;
      int  pll_from;
      int  index;
      real phase;
      chan = int'(l2_cfgs[k].chan);
      index = first + k;
      phase = real'(index) / real'(phases);
      if (2 * index >= phases) phase += 0.5 / real'(phases);
      check_aiding(l1_chans[k]);
      check_aiding_dumps(l1_chans[k]);
      l2_cfg = l2_cfgs[k];
      check_l2_track(2.0, 0.05);
      pll_from = 0;
      for (int n = 0; n < dump_infos[chan].size(); n++) begin
        $display("ch%0d dump %0d: e_p %0d e_f %0d e_c %0d state %0d pl %0d cl %0d", chan, n + 1,
                 dump_infos[chan][n].phase_err, dump_infos[chan][n].freq_err,
                 dump_infos[chan][n].code_err, dump_infos[chan][n].lock_out.flags.state,
                 dump_infos[chan][n].lock_out.flags.phase_lock,
                 dump_infos[chan][n].lock_out.flags.code_lock);
        if (dump_infos[chan][n].lock_out.flags.state != LockPll) pll_from = 0;
        else if (pll_from == 0) pll_from = n + 1;
      end
      if (dump_infos[chan].size() < dumps) begin
        note_error($sformatf("ch%0d: %0d L2 dumps in the model", chan, dump_infos[chan].size()));
      end
      $display("FIGURE %s ch%0d offset %0.2f Hz phase %0.4f cycle first e_p %0d: PLL from dump %0d of %0d, target %0d",
               figure, chan, offset_hz, phase, dump_infos[chan].size() > 0
               ? dump_infos[chan][0].phase_err : 0, pll_from, dump_infos[chan].size(), pll_limit);
      if (pll_from == 0 || pll_from > pll_limit) begin
        note_error($sformatf("ch%0d from phase %0.4f cycle: PLL from dump %0d, target %0d", chan,
                             phase, pll_from, pll_limit));
      end
    end
    $display("aiding invariant checked at %0d epochs, %0d records compared", aid_checked,
             records_checked);
    if (aid_checked == 0) note_error("no aided L2 epoch checked");
  endtask
