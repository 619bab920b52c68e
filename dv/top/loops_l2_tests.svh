  // CM pull-in and lock with aiding, every dump, latch and record against the model
  task automatic test_l2_lock();
    int            dumps;
    bit            aided;
    longint        end_block;
    record_words_t words;
    int            chan;
    if (!$value$plusargs("dumps=%d", dumps)) dumps = 16;
    aided = !$test$plusargs("unaided");
    u_rf.set_ratio(4.0);
    start_pair(50.0, aided ? 1.0 : 0.5, 0.2, aided);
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
      note_error("the CM channel is not in PLL at the end");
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
    real    worst;
    int     chan;
    chan_mode_e mode;
    record_words_t words;
    if (!$value$plusargs("steps=%d", steps)) steps = 4;
    if (!$value$plusargs("window_dumps=%d", window_dumps)) window_dumps = 3;
    if (!$value$plusargs("settle_dumps=%d", settle_dumps)) settle_dumps = 6;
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
    // a code loop gain of 0.6 per dump settles each quarter-sample step in 3 dumps
    program_l2_loops(983);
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
      first_block = change / 256 + 64 * 20 * 3;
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
    $display("FIGURE l2_code_bias_%s %0.6f chip target 0.002", mode == ModeCl ? "cl" : "cm",
             worst);
    if (worst > 0.002) note_error($sformatf("L2 code bias %0.6f chip", worst));
  endtask

  // Dual-frequency run with noise off: L1 and aided CM from one satellite with delay, Doppler,
  // Doppler rate and an ionospheric term that delays the code and advances the carrier.
  task automatic test_tec();
    real    rate;
    real    iono;
    real    iono_rate;
    int     settle_dumps;
    int     measure_dumps;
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
    u_rf.set_ratio(4.0);
    gen.noise_off = 1'b1;
    sat = new_sat(85.0);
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
    start_tracking(5.0, 0.05);
    begin
      longint lock_block;
      longint round;
      wait_pll(3, longint'(track_cfg.start_block) + 64 * 300, lock_block);
      if (lock_block < 0) begin
        note_error("no L1 PLL");
        return;
      end
      current_round(round);
      start_l2(track_cfg.chan + NumL1Channels, round + 4, ModeCm, 1'b1, 0.0, 0.05);
    end
    first = 256 * (longint'(l2_cfg.start_block) + 64 * 20 * settle_dumps);
    last = first + 256 * 64 * 20 * measure_dumps;
    run_until(last / 256 + 2);
    settle(last / 256);
    check_records(words);
    check_aiding(int'(track_cfg.chan));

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
