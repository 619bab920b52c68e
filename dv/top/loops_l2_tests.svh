  // CM pull-in and lock with aiding, or CL with +cl, every dump, latch and record against the model
  task automatic test_l2_lock();
    int            dumps;
    bit            aided;
    longint        end_block;
    record_words_t words;
    int            chan;
    if (!$value$plusargs("dumps=%d", dumps)) dumps = 16;
    aided = !$test$plusargs("unaided");
    u_rf.set_ratio(4.0);
    start_pair(50.0, aided ? 1.0 : 0.5, 0.2, aided, $test$plusargs("cl") ? ModeCl : ModeCm,
               aided);
    if (l2_cfg == null) return;
    chan = int'(l2_cfg.chan);
    end_block = longint'(l2_cfg.start_block) + 64 * 20 * dumps + 64;
    run_until(end_block);
    settle(end_block);
    check_records(words);
    check_aiding(int'(track_cfg.chan));
    check_aiding_dumps(int'(track_cfg.chan));
    if (dump_infos[chan].size() < dumps) begin
      note_error($sformatf("%0d L2 dumps in the model", dump_infos[chan].size()));
    end
    for (int k = 0; k < dump_infos[chan].size(); k++) begin
      $display("L2 dump %0d: e_p %0d e_c %0d state %0d pl %0d cl %0d", k,
               dump_infos[chan][k].phase_err, dump_infos[chan][k].code_err,
               dump_infos[chan][k].lock_out.flags.state,
               dump_infos[chan][k].lock_out.flags.phase_lock,
               dump_infos[chan][k].lock_out.flags.code_lock);
    end
    check_l2_track(2.0, 0.05);
    if (!$test$plusargs("no_lock") && dump_infos[chan].size() > 0
        && dump_infos[chan][$].lock_out.flags.state != LockPll) begin
      note_error("the L2 channel is not in PLL at the end");
    end
    $display("aiding invariant checked at %0d epochs, %0d records compared", aid_checked,
             records_checked);
    if (aided && aid_checked == 0) note_error("no aided L2 epoch checked");
  endtask

  // aiding off and on again through L1 installs, then the L1 channel reassigned (DR7)
  task automatic test_l2_aid_switch();
    int              phase_ms;
    longint          round;
    longint          off_block;
    longint          on_block;
    longint          move_block;
    longint          end_block;
    hwk_env_chan_cfg off_cfg;
    hwk_env_chan_cfg again_cfg;
    hwk_env_chan_cfg other_cfg;
    hwk_env_sat      other;
    record_words_t   words;
    int              l1_chan;
    int              aided_after;
    if (!$value$plusargs("phase_ms=%d", phase_ms)) phase_ms = 15;
    u_rf.set_ratio(4.0);
    start_pair(50.0, 1.0, 0.1, 1'b1);
    if (l2_cfg == null) return;
    l1_chan = int'(track_cfg.chan);
    run_until(longint'(l2_cfg.start_block) + 64 * phase_ms);

    // L1 off folds the aiding into the L2 loop
    current_round(round);
    off_block = round + 4;
    off_cfg = new_ca(l1_chan, off_block, 0.0, 0.0);
    off_cfg.mode = ModeOff;
    off_cfg.hold = 1'b0;
    start_channel(off_cfg);
    run_until(off_block + 64 * phase_ms);

    // L1 back on the same satellite turns aiding on again
    current_round(round);
    on_block = round + 4;
    again_cfg = new_ca(l1_chan, on_block, true_doppler(256 * on_block),
                       wrap_real(true_code(256 * on_block), 2.0 * CaLength) + CaLength);
    again_cfg.prn = sat.prn;
    again_cfg.early_spacing = 512;
    again_cfg.hold = 1'b0;
    again_cfg.set_code_state();
    start_channel(again_cfg);
    run_until(on_block + 64 * phase_ms);

    // L1 reassigned to another satellite some kHz away while channel 20+i stays aided
    other = new_sat(45.0);
    other.prn = sat.prn % 32 + 1;
    other.doppler_hz = sat.doppler_hz > 0.0 ? sat.doppler_hz - 3500.0 : sat.doppler_hz + 3500.0;
    gen.add(other);
    current_round(round);
    move_block = round + 4;
    begin
      real t;
      real position;
      t = true_time(256 * move_block);
      position = other.code_phase_chips + ChipRateHz * t + other.doppler_hz * t / L1CyclesPerChip;
      other_cfg = new_ca(l1_chan, move_block, other.doppler_hz,
                         position - real'(CaLength) * $floor(position / real'(CaLength)));
    end
    other_cfg.prn = other.prn;
    other_cfg.early_spacing = 512;
    other_cfg.hold = 1'b0;
    other_cfg.set_code_state();
    start_channel(other_cfg);
    end_block = move_block + 64 * phase_ms;
    run_until(end_block);
    settle(end_block);

    check_records(words);
    check_aiding(l1_chan);
    check_aiding_dumps(l1_chan);
    check_no_step(int'(l2_cfg.chan), off_block, "aiding off");
    check_no_step(int'(l2_cfg.chan), on_block, "aiding on");

    // every L2 latch after the reassignment carries the new L1 Doppler
    aided_after = 0;
    foreach (latch_log[k]) begin
      if (latch_log[k].kind != LatchEpoch || int'(latch_log[k].chan) != int'(l2_cfg.chan)) continue;
      if (longint'(latch_log[k].sample) < 256 * move_block) continue;
      if (!latch_log[k].rates.aid_en) note_error($sformatf("epoch %0d: L2 aiding off after the reassignment", latch_log[k].sample));
      else if (magnitude(rate_hz(int'(latch_log[k].rates.aid_q)) / 60.0 * 77.0 - other.doppler_hz) > 100.0)
      begin
        note_error($sformatf("epoch %0d: L2 aided by %0.1f Hz, L1 now at %0.1f Hz",
                             latch_log[k].sample, rate_hz(int'(latch_log[k].rates.aid_q)) / 60.0
                             * 77.0, other.doppler_hz));
      end
      aided_after++;
    end
    if (aided_after == 0) note_error("no L2 epoch after the reassignment");
    $display("aiding invariant checked at %0d epochs, %0d records compared", aid_checked,
             records_checked);
  endtask

  // L2 code bias across sub-sample delays at zero code Doppler, arms off whole samples (SR1)
  task automatic test_l2_code_bias();
    int     steps;
    int     window_dumps;
    int     settle_dumps;
    int     step_dumps;
    int     early;
    int     iq_shift;
    real    worst;
    int     chan;
    chan_mode_e mode;
    record_words_t words;
    if (!$value$plusargs("steps=%d", steps)) steps = 4;
    if (!$value$plusargs("window_dumps=%d", window_dumps)) window_dumps = 3;
    if (!$value$plusargs("settle_dumps=%d", settle_dumps)) settle_dumps = 12;
    if (!$value$plusargs("step_dumps=%d", step_dumps)) step_dumps = 5;
    if (!$value$plusargs("l2_early=%d", early)) early = 512;
    if (!$value$plusargs("iq_shift=%d", iq_shift)) iq_shift = 13;
    mode = $test$plusargs("cl") ? ModeCl : ModeCm;
    u_rf.set_ratio(4.0);
    sat = new_sat(85.0);
    sat.doppler_hz = 0.0;
    sat_l2 = new_l2_sat(sat);
    gen.noise_sigma = 1.0;
    gen.add(sat);
    gen.add(sat_l2);
    reset_all();
    program_loops(2, 4, 255, 1, 20);

    // The 20 ms L2 prompt of this signal is about 2^27. At the reset shift of 8 the lock unit's
    // 16-bit prompt saturates about 16-fold, and the phase-lock indicator then needs a phase
    // error below about 1 degree, so the shift is raised to keep the prompt in range.
    expect_write(RegLockIqShift, 32'(iq_shift), RespOkay, "LOCK_IQ_SHIFT");
    be_cfg.iq_shift = iq_shift;

    // The code loop is first order at 0.6 per dump for the early spacing in use, so a
    // quarter-sample step settles to 1 % in 5 dumps. With carrier aiding at zero Doppler a code
    // integrator has nothing to track, and the charge it takes from the install and from each
    // step decays over about 37 dumps and reads as a bias.
    program_l2_loops(int'(983.0 * 2.0 * (1.0 - real'(early) / 1024.0)), 0);
    start_tracking(0.0, 0.0);
    begin
      longint round;
      current_round(round);
      start_l2(track_cfg.chan + NumL1Channels, round + 4, mode, 1'b1, 0.0, 0.05);
    end
    chan = int'(l2_cfg.chan);
    run_until(longint'(l2_cfg.start_block) + 64 * 20 * settle_dumps);

    worst = 0.0;
    for (int step = 0; step < steps; step++) begin
      longint change;
      longint first_block;
      longint last_block;
      real    sum;
      int     count;
      wait_cycles(1);
      change = longint'(gen.hist_l2.size()) - sample_offset;
      if (step > 0) sat_l2.code_phase_chips -= 1.0 / 64.0;
      first_block = change / 256 + 64 * 20 * step_dumps;
      last_block = first_block + 64 * 20 * window_dumps;
      run_until(last_block + 2);
      collect();
      sum = 0.0;
      count = 0;
      foreach (wb_log[chan][k]) begin
        if (longint'(wb_log[chan][k].block) < first_block
            || longint'(wb_log[chan][k].block) >= last_block) continue;
        sum += code_error_l2(wb_log[chan][k]);
        count++;
      end
      wb_log[chan].delete();
      if (count == 0) begin
        note_error($sformatf("no write-backs at delay step %0d", step));
        continue;
      end
      $display("delay %0d/4 sample: L2 code bias %0.6f chip over %0d blocks", step, sum / count,
               count);
      if (magnitude(sum / count) > worst) worst = magnitude(sum / count);
    end
    settle(longint'(dut.round) - 2);
    check_records(words);
    for (int k = 0; k < dump_infos[chan].size(); k++) begin
      $display("L2 dump %0d: prompt %0d %0d e_p %0d e_c %0d state %0d pl %0d cl %0d", k,
               dump_infos[chan][k].lock_in.prompt.i, dump_infos[chan][k].lock_in.prompt.q,
               dump_infos[chan][k].phase_err, dump_infos[chan][k].code_err,
               dump_infos[chan][k].lock_out.flags.state,
               dump_infos[chan][k].lock_out.flags.phase_lock,
               dump_infos[chan][k].lock_out.flags.code_lock);
    end
    $display("FIGURE l2_code_bias_%s %0.6f chip target 0.002", mode == ModeCl ? "cl" : "cm",
             worst);
    if (worst > 0.002) note_error($sformatf("L2 code bias %0.6f chip", worst));
    if (dump_infos[chan].size() == 0 || dump_infos[chan][$].lock_out.flags.state != LockPll) begin
      note_error("the L2 channel is not in PLL at the end");
    end
  endtask

  // Dual-frequency run with noise off: L1 and aided CM from one satellite with delay, Doppler,
  // Doppler rate and an ionospheric term that delays the code and advances the carrier.
  // +doppler fixes the L1 Doppler in Hz, and +start_hz and +start_code the carrier and code
  // errors at the installs (5 Hz on L1 and 0.05 chip on both by default).
  task automatic test_tec();
    real    rate;
    real    iono;
    real    iono_rate;
    int     settle_dumps;
    int     measure_dumps;
    int     iq_shift;
    real    start_hz;
    real    start_code;
    longint first;
    longint last;
    real    carrier_rms[2];
    real    carrier_worst[2];
    real    code_rms[2];
    real    code_worst[2];
    int     count[2];
    real    start_divergence;
    real    start_injected;
    real    residual_worst;
    real    residual_sum;
    int     residual_count;
    bit     have_start;
    latch_t l1_latches[longint];
    record_words_t words;

    if (!$value$plusargs("rate=%f", rate)) rate = 5.0;
    if (!$value$plusargs("iono=%f", iono)) iono = 0.2;
    if (!$value$plusargs("iono_rate=%f", iono_rate)) iono_rate = 0.01;
    if (!$value$plusargs("settle_dumps=%d", settle_dumps)) settle_dumps = 15;
    if (!$value$plusargs("measure_dumps=%d", measure_dumps)) measure_dumps = 10;
    if (!$value$plusargs("iq_shift=%d", iq_shift)) iq_shift = 13;
    if (!$value$plusargs("start_hz=%f", start_hz)) start_hz = 5.0;
    if (!$value$plusargs("start_code=%f", start_code)) start_code = 0.05;
    u_rf.set_ratio(4.0);
    gen.noise_off = 1'b1;
    sat = new_sat(85.0);
    void'($value$plusargs("doppler=%f", sat.doppler_hz));
    sat.doppler_rate_hz_s = rng.chance(50) ? rate : -rate;
    sat.iono_chips = iono;
    sat.iono_rate_chips_s = iono_rate;
    sat_l2 = new_l2_sat(sat);
    sat_l2.iono_chips = iono * (77.0 / 60.0) ** 2;
    sat_l2.iono_rate_chips_s = iono_rate * (77.0 / 60.0) ** 2;
    gen.add(sat);
    gen.add(sat_l2);
    reset_all();
    program_loops(4, 8, 255, 1, 20);
    program_l2_loops();

    // The noise-free 20 ms CM prompt is about 2^27 and the 1 ms C/A prompt a tenth of it. At the
    // reset shift of 8 both saturate the lock unit's 16 bits, the C/N0 of a saturated prompt
    // reads 256 or below the code lock threshold, and the CM channel never leaves LockNone.
    expect_write(RegLockIqShift, 32'(iq_shift), RespOkay, "LOCK_IQ_SHIFT");
    be_cfg.iq_shift = iq_shift;

    start_tracking(start_hz, start_code);
    $display("truth: doppler %0.6f Hz, rate %0.3f Hz/s, L1 code %0.6f chip, L1 carrier %0.6f",
             sat.doppler_hz, sat.doppler_rate_hz_s, sat.code_phase_chips,
             sat.carrier_phase_cycles);
    $display("truth: L2 code %0.6f chip, L2 carrier %0.6f, sample offset %0d, cm %h cl %h",
             sat_l2.code_phase_chips, sat_l2.carrier_phase_cycles, sample_offset,
             sat_l2.cm_reset, sat_l2.cl_reset);
    begin
      longint lock_block;
      longint round;
      wait_pll(3, longint'(track_cfg.start_block) + 64 * 300, lock_block);
      if (lock_block < 0) begin
        note_error("no L1 PLL");
        return;
      end
      current_round(round);
      start_l2(track_cfg.chan + NumL1Channels, round + 4, ModeCm, 1'b1, 0.0, start_code);
    end
    first = 256 * (longint'(l2_cfg.start_block) + 64 * 20 * settle_dumps);
    last = first + 256 * 64 * 20 * measure_dumps;
    run_until(last / 256 + 2);
    settle(last / 256);
    check_records(words);
    check_aiding(int'(track_cfg.chan));

    tec_trace(first, last, iq_shift);
    latch_errors(int'(track_cfg.chan), 1'b0, first, last, carrier_rms[0], carrier_worst[0],
                 code_rms[0], code_worst[0], count[0]);
    latch_errors(int'(l2_cfg.chan), 1'b1, first, last, carrier_rms[1], carrier_worst[1],
                 code_rms[1], code_worst[1], count[1]);
    $display("steady state over %0d epochs at %0.1f Hz/s, iono %0.3f chip + %0.4f chip/s on L1",
             count[0], sat.doppler_rate_hz_s, iono, iono_rate);
    $display("FIGURE tec_l1_carrier_rms %0.6f cycle worst %0.6f target 0.001", carrier_rms[0],
             carrier_worst[0]);
    $display("FIGURE tec_l1_code_rms %0.6f chip worst %0.6f target 0.002", code_rms[0],
             code_worst[0]);
    $display("FIGURE tec_l2_carrier_rms %0.6f cycle worst %0.6f target 0.001", carrier_rms[1],
             carrier_worst[1]);
    $display("FIGURE tec_l2_code_rms %0.6f chip worst %0.6f target 0.002", code_rms[1],
             code_worst[1]);
    for (int band = 0; band < 2; band++) begin
      if (count[band] == 0) note_error($sformatf("no epochs of band %0d in the window", band));
      if (carrier_worst[band] > 0.001) begin
        note_error($sformatf("band %0d carrier error %0.6f cycle", band, carrier_worst[band]));
      end
      if (code_worst[band] > 0.002) begin
        note_error($sformatf("band %0d code error %0.6f chip", band, code_worst[band]));
      end
    end

    // L1 minus L2 code-carrier divergence against the injected 2 (I2 - I1)
    foreach (latch_log[k]) begin
      if (latch_log[k].kind == LatchEpoch && int'(latch_log[k].chan) == int'(track_cfg.chan)) begin
        l1_latches[longint'(latch_log[k].sample)] = latch_log[k];
      end
    end
    have_start = 1'b0;
    residual_worst = 0.0;
    residual_sum = 0.0;
    residual_count = 0;
    foreach (latch_log[k]) begin
      longint sample;
      real    divergence;
      real    injected;
      real    seconds;
      if (latch_log[k].kind != LatchEpoch || int'(latch_log[k].chan) != int'(l2_cfg.chan)) continue;
      sample = longint'(latch_log[k].sample);
      if (sample < first || sample >= last || !l1_latches.exists(sample)) continue;
      divergence = code_minus_carrier(l1_latches[sample], 1'b0)
          - code_minus_carrier(latch_log[k], 1'b1);
      seconds = true_time(sample);
      injected = 2.0 * ((sat_l2.iono_chips + sat_l2.iono_rate_chips_s * seconds)
                        - (sat.iono_chips + sat.iono_rate_chips_s * seconds));
      if (!have_start) begin
        start_divergence = divergence;
        start_injected = injected;
        have_start = 1'b1;
      end
      divergence = wrap_real(divergence - start_divergence, real'(CaLength));
      injected -= start_injected;
      residual_sum += (divergence - injected) ** 2;
      residual_count++;
      if (magnitude(divergence - injected) > residual_worst) begin
        residual_worst = magnitude(divergence - injected);
      end
    end
    if (residual_count == 0) note_error("no epoch pairs for the divergence");
    else begin
      $display("divergence change over the window: injected %0.5f chip", injected_total(first,
                                                                                       last));
      $display("FIGURE tec_divergence_residual_rms %0.6f chip worst %0.6f",
               $sqrt(residual_sum / residual_count), residual_worst);
    end
  endtask

  // per-epoch errors of both bands and the L2 dumps from the L2 start, the lock states in the
  // window and the prompt range of the lock unit
  function automatic void tec_trace(longint first, longint last, int iq_shift);
    int     states[2][3];
    longint largest[2];
    int     chans[2];
    chans[0] = int'(track_cfg.chan);
    chans[1] = int'(l2_cfg.chan);
    foreach (latch_log[k]) begin
      longint sample;
      bit     l2;
      real    carrier;
      real    code;
      if (latch_log[k].kind != LatchEpoch) continue;
      if (int'(latch_log[k].chan) == chans[0]) l2 = 1'b0;
      else if (int'(latch_log[k].chan) == chans[1]) l2 = 1'b1;
      else continue;
      sample = longint'(latch_log[k].sample);
      if (sample < 256 * longint'(l2_cfg.start_block) || sample >= last) continue;
      carrier = wrap_real(replica_carrier(latch_log[k].nco)
                          - (l2 ? true_carrier_l2(sample) : true_carrier(sample)), 1.0);
      code = l2 ? wrap_real(replica_code_l2(latch_log[k].nco) - true_code_l2(sample),
                            2.0 * ClLength)
          : wrap_real(replica_code(latch_log[k].nco) - true_code(sample), real'(CaLength));
      $display("epoch %0d band %0d: carrier %0.6f cycle, code %0.6f chip%s", sample, l2 ? 2 : 1,
               carrier, code, (sample >= first) ? " (window)" : "");
    end
    for (int band = 0; band < 2; band++) begin
      largest[band] = 0;
      for (int state = 0; state < 3; state++) states[band][state] = 0;
      for (int k = 0; k < dump_infos[chans[band]].size(); k++) begin
        hwk_model_be_pkg::dump_info_t info;
        longint sample;
        longint value;
        info = dump_infos[chans[band]][k];
        sample = 256 * longint'(info.lock_in.block) + longint'(info.lock_in.offset);
        if (band == 1) begin
          $display("%s prompt %0d %0d", $sformatf(
                   "L2 dump block %0d: e_p %0d e_c %0d state %0d pl %0d cl %0d cn0 %0.2f",
                   info.effective_block, info.phase_err, info.code_err,
                   info.lock_out.flags.state, info.lock_out.flags.phase_lock,
                   info.lock_out.flags.code_lock, real'(info.lock_out.cn0) / 256.0),
                   info.lock_in.prompt.i, info.lock_in.prompt.q);
        end
        if (sample < first || sample >= last) continue;
        states[band][int'(info.lock_out.flags.state)]++;
        value = longint'(info.lock_in.prompt.i);
        if (value < 0) value = -value;
        if (value > largest[band]) largest[band] = value;
        value = longint'(info.lock_in.prompt.q);
        if (value < 0) value = -value;
        if (value > largest[band]) largest[band] = value;
      end
      $display("%s, largest prompt %0d (%0d after the shift)", $sformatf(
               "band %0d window dumps: %0d in LockNone, %0d in LockFll, %0d in LockPll",
               band + 1, states[band][0], states[band][1], states[band][2]), largest[band],
               largest[band] >>> iq_shift);
      if ((largest[band] >>> iq_shift) > 32767) begin
        note_error($sformatf("band %0d prompt %0d saturates the lock unit at LOCK_IQ_SHIFT %0d",
                             band + 1, largest[band], iq_shift));
      end
    end
  endfunction

  // loop gain of one coefficient in rate units per unit of error
  function automatic real float_gain(int set, hwk_model_be_pkg::gain_e which);
    longint value;
    int     shift;
    value = longint'(signed'(be_cfg.coef[set][which][15:0]));
    shift = int'(be_cfg.coef[set][which][20:16]);
    return real'(value) * $pow(2.0, real'(-16 - shift));
  endfunction

  // A double-precision twin of the L2 channel. It correlates the recorded L2 samples with an
  // exact replica in the slot of the channel's mode and runs the same discriminator, loop
  // equations, dump timing and L1 aiding, and it returns its carrier phase at every epoch sample
  // up to the last sample. The CM twin uses the Costas discriminator on the CM slot, the CL twin
  // the four-quadrant discriminator on the CL slot.
  function automatic void float_l2_track(longint last, bit cl, ref real phase_at[longint]);
    int     l1_chan;
    int     set;
    int     next_aid;
    int     slot;
    longint sample;
    longint first;
    longint epoch;
    longint period;
    longint pending_block;
    bit     pending;
    real    early;
    real    carrier;
    real    own_rate;
    real    code;
    real    code_rate;
    real    freq;
    real    code_int;
    real    aid;
    real    pending_own;
    real    pending_code;
    real    if_rate;
    real    c1;
    real    c2;
    real    d1;
    real    d2;
    real    prompt_i;
    real    prompt_q;
    real    early_i;
    real    early_q;
    real    late_i;
    real    late_q;

    l1_chan = int'(track_cfg.chan);
    set = 2 * int'(l2_cfg.coef_set) + 1;
    c1 = float_gain(set, hwk_model_be_pkg::GainC1);
    c2 = float_gain(set, hwk_model_be_pkg::GainC2);
    d1 = float_gain(set, hwk_model_be_pkg::GainD1) / 2.0;
    d2 = float_gain(set, hwk_model_be_pkg::GainD2) / 2.0;
    early = real'(l2_cfg.early_spacing) / 1024.0;
    if_rate = real'(l2_if) / 4294967296.0;
    slot = cl ? 1 : 0;

    // start from the staged configuration
    first = 256 * longint'(l2_cfg.start_block);
    carrier = real'(l2_cfg.carr_frac) / 4294967296.0;
    own_rate = real'(l2_cfg.carr_rate) / 4294967296.0;
    code = real'(l2_cfg.code_period) * L2CompositeLength + real'(l2_cfg.code_chip)
        + real'(l2_cfg.code_frac) / 4294967296.0;
    code_rate = real'(l2_cfg.code_rate) / 4294967296.0;
    next_aid = 0;
    aid = 0.0;
    pending = 1'b0;
    pending_block = 0;
    pending_own = 0.0;
    pending_code = 0.0;
    prompt_i = 0.0;
    prompt_q = 0.0;
    early_i = 0.0;
    early_q = 0.0;
    late_i = 0.0;
    late_q = 0.0;
    period = EpochPeriod;
    epoch = epoch_first;
    while (epoch < first) epoch += period;

    for (sample = first; sample < last; sample++) begin
      logic [7:0] value;
      real x_i;
      real x_q;
      real y_i;
      real y_q;
      real angle;
      real chip;
      longint prompt_chip;
      longint early_chip;
      longint late_chip;
      real period_before;

      // updates and aiding at block starts
      if (sample % 256 == 0) begin
        longint block;
        block = sample / 256;
        if (pending && pending_block == block) begin
          own_rate = pending_own;
          code_rate = pending_code;
          pending = 1'b0;
        end
        while (next_aid < dump_infos[l1_chan].size()
               && longint'(dump_infos[l1_chan][next_aid].effective_block) <= block) begin
          if (dump_infos[l1_chan][next_aid].wrote) begin
            aid = real'(int'(dump_infos[l1_chan][next_aid].rates.carr_rate) - l1_if) * 60.0 / 77.0
                / 4294967296.0;
          end
          next_aid++;
        end
        if (sample == first) begin
          freq = own_rate - if_rate;
          code_int = code_rate - 0.0625 - (freq + aid) / L2CyclesPerChip;
        end
      end
      if (sample == epoch) begin
        phase_at[epoch] = carrier;
        epoch += period;
      end

      // correlate in the slot of the mode
      value = history(BandL2, sample + sample_offset);
      x_i = real'(2 * int'(signed'(value[7:4])) + 1);
      x_q = real'(2 * int'(signed'(value[3:0])) + 1);
      angle = TwoPi * carrier;
      y_i = x_i * $cos(angle) + x_q * $sin(angle);
      y_q = x_q * $cos(angle) - x_i * $sin(angle);
      prompt_chip = longint'($floor(code));
      early_chip = longint'($floor(code + early));
      late_chip = longint'($floor(code - early));
      if (prompt_chip % 2 == slot) begin
        chip = gen.code_value(sat_l2, prompt_chip);
        prompt_i += chip * y_i;
        prompt_q += chip * y_q;
      end
      if (early_chip % 2 == slot) begin
        chip = gen.code_value(sat_l2, early_chip);
        early_i += chip * y_i;
        early_q += chip * y_q;
      end
      if (late_chip % 2 == slot) begin
        chip = gen.code_value(sat_l2, late_chip);
        late_i += chip * y_i;
        late_q += chip * y_q;
      end

      // advance, and dump when the prompt enters a new cm period
      carrier += own_rate + aid;
      carrier -= $floor(carrier);
      period_before = $floor(code / L2CompositeLength);
      code += code_rate;
      if ($floor(code / L2CompositeLength) != period_before) begin
        real phase_err;
        real code_err;
        real magnitude_early;
        real magnitude_late;
        code -= 2.0 * ClLength * $floor(code / (2.0 * ClLength));
        if (prompt_i == 0.0 && prompt_q == 0.0) phase_err = 0.0;
        else if (cl) phase_err = $atan2(prompt_q, prompt_i) / TwoPi;
        else if (prompt_i == 0.0) phase_err = 0.0;
        else phase_err = $atan(prompt_q / prompt_i) / TwoPi;
        magnitude_early = $sqrt(early_i * early_i + early_q * early_q);
        magnitude_late = $sqrt(late_i * late_i + late_q * late_q);
        code_err = (magnitude_early + magnitude_late == 0.0) ? 0.0
            : (magnitude_early - magnitude_late) / (magnitude_early + magnitude_late);
        freq += c2 * 20.0 * phase_err;
        code_int += d2 * 20.0 * code_err;
        pending_own = if_rate + freq + c1 * phase_err;
        pending_code = 0.0625 + (freq + c1 * phase_err + aid) / L2CyclesPerChip + code_int
            + d1 * code_err;
        pending_block = (sample + 1) / 256 + 1;
        pending = 1'b1;
        prompt_i = 0.0;
        prompt_q = 0.0;
        early_i = 0.0;
        early_q = 0.0;
        late_i = 0.0;
        late_q = 0.0;
      end
    end
  endfunction

  // sign of the truth that a replica follows, +1 or -1, from the epochs in a window
  function automatic real l2_truth_sign(longint first, longint last, ref real phase_at[longint]);
    real sum_cos[2];
    real sum_sin[2];
    foreach (sum_cos[k]) begin
      sum_cos[k] = 0.0;
      sum_sin[k] = 0.0;
    end
    foreach (phase_at[sample]) begin
      if (sample < first || sample >= last) continue;
      for (int s = 0; s < 2; s++) begin
        real difference;
        difference = phase_at[sample] - (s == 0 ? 1.0 : -1.0) * true_carrier_l2(sample);
        sum_cos[s] += $cos(2.0 * TwoPi * difference);
        sum_sin[s] += $sin(2.0 * TwoPi * difference);
      end
    end
    return ($sqrt(sum_cos[0] ** 2 + sum_sin[0] ** 2) >= $sqrt(sum_cos[1] ** 2 + sum_sin[1] ** 2))
        ? 1.0 : -1.0;
  endfunction

  // replica minus the truth it follows at every epoch of the L2 channel in a window
  function automatic void l2_phase_errors(longint first, longint last, ref real phase_at[longint],
                                          ref real errors[longint]);
    real sign;
    sign = l2_truth_sign(first, last, phase_at);
    errors.delete();
    foreach (phase_at[sample]) begin
      if (sample < first || sample >= last) continue;
      errors[sample] = wrap_real(phase_at[sample] - sign * true_carrier_l2(sample), 1.0);
    end
  endfunction

  // standard deviation about the circular mean, with errors folded to the discriminator's span
  // (half a cycle for costas, a whole cycle for the pure pll)
  function automatic real phase_spread(ref real errors[longint], input real span,
                                       output real centre);
    real sum_cos;
    real sum_sin;
    real total;
    int  count;
    sum_cos = 0.0;
    sum_sin = 0.0;
    foreach (errors[sample]) begin
      sum_cos += $cos(TwoPi / span * errors[sample]);
      sum_sin += $sin(TwoPi / span * errors[sample]);
    end
    centre = $atan2(sum_sin, sum_cos) * span / TwoPi;
    total = 0.0;
    count = 0;
    foreach (errors[sample]) begin
      total += wrap_real(errors[sample] - centre, span) ** 2;
      count++;
    end
    return (count == 0) ? 0.0 : $sqrt(total / count);
  endfunction

  // Replica minus the truth in whole cycles, the carrier step included, so that a slip of half
  // or one cycle stays visible. carr_int wraps at 2^32, so differences of these values must be
  // wrapped to 2^32 before use.
  function automatic void l2_unwrapped_errors(real sign, ref latch_t latches[longint],
                                              ref real errors[longint]);
    errors.delete();
    foreach (latches[sample]) begin
      real truth;
      truth = true_carrier_l2(sample);
      foreach (sat_l2.step_sample[k]) begin
        if (sample + sample_offset >= sat_l2.step_sample[k]) truth += sat_l2.step_cycles[k];
      end
      errors[sample] = replica_carrier(latches[sample].nco) - sign * truth;
    end
  endfunction

  // mean of unwrapped errors over a window, about the first of them
  function automatic real unwrapped_mean(ref real errors[longint], input longint first,
                                         input longint last, output int count);
    real base;
    real total;
    bit  have_base;
    have_base = 1'b0;
    base = 0.0;
    total = 0.0;
    count = 0;
    foreach (errors[sample]) begin
      if (sample < first || sample >= last) continue;
      if (!have_base) begin
        base = errors[sample];
        have_base = 1'b1;
      end
      total += wrap_real(errors[sample] - base, 4294967296.0);
      count++;
    end
    return (count == 0) ? 0.0 : base + total / count;
  endfunction

  // sample at which the truth's l2 code enters the cm period after a sample
  function automatic longint next_cm_epoch(longint after);
    real    target;
    longint sample;
    target = L2CompositeLength * ($floor(true_code_l2(after) / L2CompositeLength) + 1.0);
    sample = after;
    repeat (3) begin
      sample = sample + longint'((target - true_code_l2(sample)) * 16.0);
    end
    while (true_code_l2(sample) >= target) sample--;
    while (true_code_l2(sample + 1) < target) sample++;
    return sample + 1;
  endfunction


  // Lock and loop settings of the scintillation run, written once the L1 channel holds PLL. The
  // L1 pull-in set takes the tracking gains, because in the fade the 1 ms C/A dumps have an SNR
  // near one, and the pull-in FLL would then follow noise and pass it to L2 through the aiding.
  // Code lock is lost below 21 dB-Hz, because a CM or CL prompt holds half the L2 power and
  // reads 27 dB-Hz in the fade. It takes two windows in a row below that, because a window over
  // an edge of the fade reads far below either side. The discriminator step threshold is half the
  // capture of the channel's discriminator.
  task automatic program_scint(bit cl, int slip_threshold);
    logic [31:0] word;
    for (int which = 0; which < 7; which++) begin
      word = be_cfg.coef[1][which];
      expect_write(RegCoefC1 + 16'(4 * which), word, RespOkay,
                   $sformatf("COEF set 0 gain %0d", which));
      be_cfg.coef[0][which] = word;
    end
    expect_write(RegLockCodeThr, (32'h1500 << 16) | 32'h1800, RespOkay, "LOCK_CODE_THR");
    be_cfg.code_on  = 'h1800;
    be_cfg.code_off = 'h1500;
    expect_write(RegLockCodeCount, 32'd2, RespOkay, "LOCK_CODE_COUNT");
    be_cfg.code_count = 2;
    expect_write(RegLockSlipThr, 32'(slip_threshold), RespOkay, "LOCK_SLIP_THR");
    be_cfg.slip_threshold = slip_threshold;
    $display("scintillation run on %s, slip threshold %0.4f cycle", cl ? "CL" : "CM",
             real'(slip_threshold) / 65536.0);
  endtask

  // Scintillation run at 45 dB-Hz on the aided L2 channel, installed in CL mode or with +cm in CM
  // mode: phase jitter against the double-precision twin fed the same samples, a 15 dB fade of
  // 200 ms on both bands with no slip, a phase step past the discriminator's capture flagged in
  // the record of the epoch after its dump, and every 100 Hz record.
  task automatic test_scint();
    real           cn0;
    real           fade_db;
    real           step_cycles;
    real           span;
    int            slip_threshold;
    int            settle_dumps;
    int            window_dumps;
    int            recover_dumps;
    int            after_dumps;
    int            fade_ms;
    int            chan;
    bit            cl;
    chan_mode_e    mode;
    longint        window_first;
    longint        window_last;
    longint        fade_first;
    longint        fade_last;
    longint        step_sample;
    longint        step_dump;
    longint        end_sample;
    longint        slip_epoch;
    longint        previous;
    latch_t        rtl_latches[longint];
    real           rtl_phase[longint];
    real           float_phase[longint];
    real           rtl_errors[longint];
    real           float_errors[longint];
    real           unwrapped[longint];
    real           rtl_spread;
    real           float_spread;
    real           centre;
    real           unused;
    real           sign;
    real           worst_fade;
    real           before_step;
    real           after_step;
    real           jump;
    int            before_count;
    int            after_count;
    int            fade_count;
    bit            record_slip[longint];
    logic [63:0]   record_prompt[longint];
    int            gaps;
    int            empty;
    int            wrong_mode;
    record_words_t words;

    cl = !$test$plusargs("cm");
    mode = cl ? ModeCl : ModeCm;
    // capture is half a cycle for the four-quadrant pll and a quarter for costas
    span = cl ? 1.0 : 0.5;
    slip_threshold = cl ? 'h4000 : 'h2000;
    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 45.0;
    if (!$value$plusargs("fade_db=%f", fade_db)) fade_db = 15.0;
    if (!$value$plusargs("fade_ms=%d", fade_ms)) fade_ms = 200;
    if (!$value$plusargs("step=%f", step_cycles)) step_cycles = cl ? 0.65 : 0.3;
    if (!$value$plusargs("settle_dumps=%d", settle_dumps)) settle_dumps = 15;
    if (!$value$plusargs("window_dumps=%d", window_dumps)) window_dumps = 30;
    if (!$value$plusargs("recover_dumps=%d", recover_dumps)) recover_dumps = 10;
    if (!$value$plusargs("after_dumps=%d", after_dumps)) after_dumps = 8;
    void'($value$plusargs("slip_threshold=%d", slip_threshold));
    u_rf.set_ratio(4.0);
    start_pair(cn0, 0.0, 0.05, 1'b1, mode);
    if (l2_cfg == null) return;
    program_scint(cl, slip_threshold);
    chan = int'(l2_cfg.chan);

    // schedule the fade and the step behind the jitter window
    window_first = 256 * (longint'(l2_cfg.start_block) + 64 * 20 * settle_dumps);
    window_last = window_first + 256 * 64 * 20 * window_dumps;
    fade_first = window_last + 256 * 64 * 20;
    fade_last = fade_first + longint'(fade_ms) * 16368;
    sat.add_fade(fade_first + sample_offset, fade_last + sample_offset, fade_db);
    sat_l2.add_fade(fade_first + sample_offset, fade_last + sample_offset, fade_db);
    step_dump = next_cm_epoch(fade_last + 256 * 64 * 20 * longint'(recover_dumps));
    // 2000 samples into the dump, so that the dump that holds the step sees nearly all of it
    step_sample = step_dump + 2000;
    sat_l2.add_phase_step(step_sample + sample_offset, step_cycles);
    end_sample = step_sample + 256 * 64 * 20 * after_dumps;
    $display("jitter window %0d to %0d, fade %0d to %0d, step of %0.2f cycle at %0d",
             window_first, window_last, fade_first, fade_last, step_cycles, step_sample);
    run_until(end_sample / 256 + 2);
    settle(end_sample / 256);
    check_records(words);

    // phase jitter against the double-precision twin
    foreach (latch_log[k]) begin
      if (latch_log[k].kind != LatchEpoch || int'(latch_log[k].chan) != chan) continue;
      rtl_latches[longint'(latch_log[k].sample)] = latch_log[k];
      rtl_phase[longint'(latch_log[k].sample)] = replica_carrier(latch_log[k].nco);
    end
    float_l2_track(window_last, cl, float_phase);
    l2_phase_errors(window_first, window_last, rtl_phase, rtl_errors);
    l2_phase_errors(window_first, window_last, float_phase, float_errors);
    rtl_spread = phase_spread(rtl_errors, span, unused);
    float_spread = phase_spread(float_errors, span, unused);
    $display("FIGURE scint_%s_phase_std %0.6f cycle, double-precision twin %0.6f cycle, ratio %0.4f over %0d epochs, target within 15%%",
             cl ? "cl" : "cm", rtl_spread, float_spread, rtl_spread / float_spread,
             rtl_errors.size());
    if (rtl_errors.size() < window_dumps || float_errors.size() != rtl_errors.size()) begin
      note_error($sformatf("%0d and %0d epochs in the jitter window", rtl_errors.size(),
                           float_errors.size()));
    end else if (magnitude(rtl_spread / float_spread - 1.0) > 0.15) begin
      note_error($sformatf("phase jitter %0.6f cycle against %0.6f cycle", rtl_spread,
                           float_spread));
    end

    // the fade leaves the carrier on the lock point of the jitter window, in whole cycles
    sign = l2_truth_sign(window_first, window_last, rtl_phase);
    l2_unwrapped_errors(sign, rtl_latches, unwrapped);
    centre = unwrapped_mean(unwrapped, window_first, window_last, before_count);
    worst_fade = 0.0;
    fade_count = 0;
    foreach (unwrapped[sample]) begin
      real deviation;
      if (sample < window_last || sample >= step_sample) continue;
      deviation = magnitude(wrap_real(unwrapped[sample] - centre, 4294967296.0));
      if (deviation > worst_fade) worst_fade = deviation;
      fade_count++;
    end
    $display("FIGURE scint_%s_fade_phase_worst %0.6f cycle over %0d epochs", cl ? "cl" : "cm",
             worst_fade, fade_count);
    if (fade_count == 0) note_error("no epochs around the fade");
    else if (worst_fade > 0.25) note_error($sformatf("fade moved the carrier by %0.4f cycle",
                                                     worst_fade));

    // past capture the loop settles a whole ambiguity away from the stepped signal
    before_step = unwrapped_mean(unwrapped, step_sample - 256 * 64 * 20 * 2, step_sample,
                                 before_count);
    after_step = unwrapped_mean(unwrapped, end_sample - 256 * 64 * 20 * 2, end_sample,
                                after_count);
    jump = wrap_real(after_step - before_step, 4294967296.0);
    $display("FIGURE scint_%s_step_jump %0.4f cycle after %0d dumps, %0.4f cycle from the nearest multiple of %0.1f",
             cl ? "cl" : "cm", jump, after_dumps, jump - span * $floor(jump / span + 0.5), span);
    if (before_count == 0 || after_count == 0) note_error("no epochs either side of the step");
    else if (magnitude(jump) < span / 2.0
             || magnitude(jump - span * $floor(jump / span + 0.5)) > 0.1) begin
      note_error($sformatf("carrier moved %0.4f cycle against the stepped signal, not a slip of %0.1f",
                           jump, span));
    end

    foreach (dump_infos[chan][k]) begin
      $display("L2 dump %0d at %0d: e_p %0.4f cycle state %0d pl %0d cl %0d slip %0d cn0 %0.2f", k,
               256 * longint'(dump_infos[chan][k].lock_in.block)
               + longint'(dump_infos[chan][k].lock_in.offset),
               real'(dump_infos[chan][k].phase_err) / 65536.0,
               dump_infos[chan][k].lock_out.flags.state,
               dump_infos[chan][k].lock_out.flags.phase_lock,
               dump_infos[chan][k].lock_out.flags.code_lock, dump_infos[chan][k].lock_out.flags.slip,
               real'(dump_infos[chan][k].lock_out.cn0) / 256.0);
    end

    // records of the L2 channel
    wrong_mode = 0;
    foreach (u_mem.completed[k]) begin
      record_words_t record;
      if (u_mem.completed[k].resp != RespOkay) continue;
      record = u_mem.completed[k].data;
      if (int'(record[6][5:0]) != chan) continue;
      record_slip[longint'(record[0])] = record[6][28];
      record_prompt[longint'(record[0])] = record[4];
      if (record[6][10:8] != 3'(mode)) wrong_mode++;
    end
    if (wrong_mode != 0) note_error($sformatf("%0d L2 records not in mode %0d", wrong_mode, mode));
    slip_epoch = -1;
    foreach (dump_infos[chan][k]) begin
      longint dump_sample;
      dump_sample = 256 * longint'(dump_infos[chan][k].lock_in.block)
          + longint'(dump_infos[chan][k].lock_in.offset);
      if (dump_sample > step_sample) begin
        $display("dump at %0d after the step: e_p %0.4f cycle, state %0d, slip %0d", dump_sample,
                 real'(dump_infos[chan][k].phase_err) / 65536.0,
                 dump_infos[chan][k].lock_out.flags.state, dump_infos[chan][k].lock_out.flags.slip);
        foreach (record_slip[sample]) begin
          if (sample >= dump_sample) begin
            slip_epoch = sample;
            break;
          end
        end
        break;
      end
    end
    foreach (record_slip[sample]) begin
      if (sample >= window_first && sample < slip_epoch && record_slip[sample]) begin
        note_error($sformatf("slip flag in the record of epoch %0d", sample));
      end
    end
    if (slip_epoch < 0 || !record_slip.exists(slip_epoch)) note_error("no record after the step");
    else if (!record_slip[slip_epoch]) begin
      note_error($sformatf("no slip flag in the record of epoch %0d after the step", slip_epoch));
    end else begin
      $display("FIGURE scint_%s_step_slip flagged in the record of epoch %0d", cl ? "cl" : "cm",
               slip_epoch);
    end

    // a record with a prompt at every 100 Hz epoch
    gaps = 0;
    empty = 0;
    previous = -1;
    foreach (record_prompt[sample]) begin
      if (sample < window_first) continue;
      if (previous >= 0 && sample - previous != EpochPeriod) gaps++;
      if (record_prompt[sample] == '0) empty++;
      previous = sample;
    end
    $display("FIGURE scint_%s_records %0d L2 records at 100 Hz, %0d gaps, %0d without a prompt",
             cl ? "cl" : "cm", record_prompt.size(), gaps, empty);
    if (gaps != 0 || empty != 0) note_error("L2 records missing or without a prompt");
    $display("%0d records compared", records_checked);
  endtask
