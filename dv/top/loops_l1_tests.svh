  // carrier and code error in steady state, against the acceptance figures; +doppler fixes
  // the Doppler in Hz
  task automatic test_steady();
    real    rate;
    int     settle_ms;
    int     measure_ms;
    longint lock_block;
    longint first_block;
    longint last_block;
    real    sum_cos[2];
    real    sum_sin[2];
    real    spread[2];
    real    constant;
    int     sign;
    real    carrier_rms;
    real    carrier_lag;
    real    code_sum;
    real    code_square;
    real    code_rms;
    real    code_mean;
    int     count;
    int     chan;
    record_words_t words;

    if (!$value$plusargs("rate=%f", rate)) rate = 5.0;
    if (!$value$plusargs("settle_ms=%d", settle_ms)) settle_ms = 100;
    if (!$value$plusargs("measure_ms=%d", measure_ms)) measure_ms = 100;
    u_rf.set_ratio(4.0);
    sat = new_sat(85.0);
    void'($value$plusargs("doppler=%f", sat.doppler_hz));
    sat.doppler_rate_hz_s = rng.chance(50) ? rate : -rate;
    gen.noise_sigma = 1.0;
    gen.add(sat);
    reset_all();
    program_loops(4, 8, 255, 1, 20);
    start_tracking(100.0, 0.2);
    chan = int'(track_cfg.chan);
    wait_pll(3, longint'(track_cfg.start_block) + 64 * 400, lock_block);
    if (lock_block < 0) begin
      note_error("no PLL");
      return;
    end
    first_block = lock_block + 64 * settle_ms;
    last_block = first_block + 64 * measure_ms;
    run_until(last_block + 2);
    settle(last_block);
    check_records(words);

    // carrier phase against the truth, with the sign convention and constant taken from the data
    for (int k = 0; k < 2; k++) begin
      sum_cos[k] = 0.0;
      sum_sin[k] = 0.0;
    end
    foreach (wb_log[chan][k]) begin
      longint sample;
      if (longint'(wb_log[chan][k].block) < first_block
          || longint'(wb_log[chan][k].block) >= last_block) continue;
      sample = 256 * (longint'(wb_log[chan][k].block) + 1);
      for (int s = 0; s < 2; s++) begin
        real difference;
        difference = replica_carrier(wb_log[chan][k].dyn.nco)
            - (s == 0 ? 1.0 : -1.0) * true_carrier(sample);
        sum_cos[s] += $cos(2.0 * TwoPi * difference);
        sum_sin[s] += $sin(2.0 * TwoPi * difference);
      end
    end
    for (int s = 0; s < 2; s++) spread[s] = $sqrt(sum_cos[s] ** 2 + sum_sin[s] ** 2);
    sign = (spread[0] >= spread[1]) ? 0 : 1;
    constant = $atan2(sum_sin[sign], sum_cos[sign]) / (2.0 * TwoPi);
    carrier_rms = 0.0;
    code_sum = 0.0;
    code_square = 0.0;
    count = 0;
    foreach (wb_log[chan][k]) begin
      longint sample;
      real    deviation;
      real    error_chips;
      if (longint'(wb_log[chan][k].block) < first_block
          || longint'(wb_log[chan][k].block) >= last_block) continue;
      sample = 256 * (longint'(wb_log[chan][k].block) + 1);
      deviation = wrap_real(replica_carrier(wb_log[chan][k].dyn.nco)
                            - (sign == 0 ? 1.0 : -1.0) * true_carrier(sample) - constant, 0.5);
      carrier_rms += deviation ** 2;
      error_chips = code_error(wb_log[chan][k]);
      code_sum += error_chips;
      code_square += error_chips ** 2;
      count++;
    end
    if (count == 0) begin
      note_error("no write-backs in the measurement window");
      return;
    end
    carrier_rms = $sqrt(carrier_rms / count);
    code_mean = code_sum / count;
    code_rms = $sqrt(code_square / count);

    // the constant hides a steady lag, so take that from the discriminator mean
    carrier_lag = 0.0;
    count = 0;
    foreach (dump_infos[chan][k]) begin
      if (longint'(dump_infos[chan][k].effective_block) <= first_block
          || longint'(dump_infos[chan][k].effective_block) > last_block) continue;
      carrier_lag += real'(dump_infos[chan][k].phase_err) / 65536.0;
      count++;
    end
    if (count > 0) carrier_lag = carrier_lag / count;

    $display("steady state over %0d ms at %0.1f Hz/s (sign %0d, constant %0.4f cycle)",
             measure_ms, sat.doppler_rate_hz_s, sign, constant);
    $display("FIGURE carrier_phase_rms %0.6f cycle target 0.001", carrier_rms);
    $display("FIGURE carrier_phase_lag %0.6f cycle target 0.001", magnitude(carrier_lag));
    $display("FIGURE code_error_rms %0.6f chip target 0.002", code_rms);
    $display("code error mean %0.6f chip", code_mean);
    if (carrier_rms > 0.001) note_error($sformatf("carrier phase rms %0.6f cycle", carrier_rms));
    if (magnitude(carrier_lag) > 0.001) note_error($sformatf("carrier lag %0.6f cycle", carrier_lag));
    if (code_rms > 0.002) note_error($sformatf("code error rms %0.6f chip", code_rms));
    check_track(1.0, 0.01, 1'b0);
  endtask

  // Sample and chip clocks are locked 16 to 1, so the bias repeats every sample of delay and
  // one sample swept in sixteenths covers every sub-sample position.
  task automatic test_code_bias();
    int     window_ms;
    int     steps;
    int     first_step;
    longint lock_block;
    longint window_start;
    real    worst;
    int     chan;
    record_words_t words;

    if (!$value$plusargs("window_ms=%d", window_ms)) window_ms = 36;
    if (!$value$plusargs("steps=%d", steps)) steps = 8;
    if (!$value$plusargs("first_step=%d", first_step)) first_step = 0;
    u_rf.set_ratio(4.0);
    sat = new_sat(85.0);
    sat.doppler_hz = 0.0;
    sat.code_phase_chips = $floor(sat.code_phase_chips) - real'(first_step) / 256.0;
    gen.noise_sigma = 1.0;
    gen.add(sat);
    reset_all();
    program_loops(4, 8, 255, 1, 20);
    start_tracking(50.0, 0.1);
    chan = int'(track_cfg.chan);
    wait_pll(3, longint'(track_cfg.start_block) + 64 * 300, lock_block);
    if (lock_block < 0) begin
      note_error("no PLL");
      return;
    end
    run_until(lock_block + 64 * 50);

    worst = 0.0;
    for (int step = 0; step < steps; step++) begin
      longint change;
      longint first_block;
      longint last_block;
      real    sum;
      int     count;

      // the delay moves for samples not yet generated, so the truth changes with it
      wait_cycles(1);
      change = longint'(gen.hist_l1.size()) - sample_offset;
      if (step > 0) sat.code_phase_chips -= 1.0 / 256.0;
      window_start = change / 256 + 2;
      first_block = window_start + 64 * (window_ms - 16);
      last_block = window_start + 64 * window_ms;
      run_until(last_block + 2);
      collect();
      sum = 0.0;
      count = 0;
      foreach (wb_log[chan][k]) begin
        if (longint'(wb_log[chan][k].block) < first_block
            || longint'(wb_log[chan][k].block) >= last_block) continue;
        sum += code_error(wb_log[chan][k]);
        count++;
      end
      wb_log[chan].delete();
      if (count == 0) begin
        note_error($sformatf("no write-backs at delay step %0d", step));
        continue;
      end
      $display("delay %0d/16 sample: code bias %0.6f chip over %0d blocks", first_step + step,
               sum / count, count);
      if (magnitude(sum / count) > worst) worst = magnitude(sum / count);
    end
    settle(longint'(dut.round) - 2);
    check_records(words);
    $display("FIGURE code_bias_max_from_%0d %0.6f chip target 0.002", first_step, worst);
    if (worst > 0.002) note_error($sformatf("code bias %0.6f chip", worst));
  endtask

  // C/N0 from the records against the generator setting
  task automatic test_cn0();
    real    cn0;
    int     window;
    int     windows;
    longint lock_block;
    longint measure_from;
    longint end_block;
    real    sum;
    int     count;
    record_words_t words;

    if (!$value$plusargs("cn0=%f", cn0)) cn0 = 45.0;
    if (!$value$plusargs("window=%d", window)) window = 6;
    if (!$value$plusargs("windows=%d", windows)) windows = 4;
    u_rf.set_ratio(4.0);
    sat = new_sat(cn0);
    gen.add(sat);
    reset_all();
    program_loops(window, 8, 255, 1, 20);
    start_tracking(30.0, 0.1);
    // near 35 dB-Hz the phase-lock indicator cannot pass its 0.8 threshold with 1 ms dumps
    wait_pll(3, longint'(track_cfg.start_block) + 64 * 400, lock_block, 1'b1);
    if (lock_block < 0) begin
      note_error("no code lock");
      return;
    end
    measure_from = 256 * (lock_block + 64 * (1 << window));
    end_block = measure_from / 256 + 64 * windows * (1 << window) + 4;
    run_until(end_block);
    settle(end_block);
    check_records(words);

    // one value per closed window, taken from the records that follow it
    sum = 0.0;
    count = 0;
    begin
      int last_value;
      last_value = -1;
      foreach (u_mem.completed[k]) begin
        int value;
        if (u_mem.completed[k].resp != RespOkay) continue;
        if (int'(u_mem.completed[k].data[6][5:0]) != int'(track_cfg.chan)) continue;
        if (longint'(u_mem.completed[k].data[0]) < measure_from) continue;
        value = int'(u_mem.completed[k].data[5][63:48]);
        if (value == last_value) continue;
        last_value = value;
        sum += real'(value) / 256.0;
        count++;
      end
    end
    if (count == 0) begin
      note_error("no C/N0 in the records");
      return;
    end
    $display("C/N0 over %0d windows of %0d dumps: %0.2f dB-Hz, generator %0.1f dB-Hz", count,
             1 << window, sum / count, cn0);
    $display("FIGURE cn0_error_%0d %0.3f dB target 1", int'(cn0), magnitude(sum / count - cn0));
    if (magnitude(sum / count - cn0) > 1.0) begin
      note_error($sformatf("C/N0 %0.2f dB-Hz for %0.1f dB-Hz", sum / count, cn0));
    end
  endtask
