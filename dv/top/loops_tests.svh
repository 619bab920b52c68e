  typedef hwk_model_be_pkg::record_words_t record_words_t;

  localparam logic [15:0] RegCoefBase = 16'h0800;
  localparam logic [15:0] RegLockPllCount = 16'h0A08;
  localparam logic [15:0] RegLockCn0Win = 16'h0A0C;
  localparam logic [15:0] RegLockBsMin = 16'h0A18;
  localparam logic [15:0] RegLockBsCtrl = 16'h0A1C;
  localparam int unsigned EpochPeriod = 163680;
  localparam int unsigned RingSize = 64;
  localparam real TwoPi = 6.283185307179586;

  hwk_env_sat      sat;
  hwk_env_chan_cfg track_cfg;
  hwk_env_chan_cfg guide_cfg;
  int              l1_if;
  longint          first_epoch;
  logic [39:0]     ring_base;
  int              records_checked = 0;

  // generator truth at design sample s
  function automatic real true_time(longint sample);
    return real'(sample + sample_offset) / SampleRateHz;
  endfunction

  function automatic real true_code(longint sample);
    real t;
    t = true_time(sample);
    return sat.code_phase_chips + ChipRateHz * t
        + (sat.doppler_hz * t + 0.5 * sat.doppler_rate_hz_s * t * t) / L1CyclesPerChip;
  endfunction

  function automatic real true_carrier(longint sample);
    real t;
    real phase;
    t = true_time(sample);
    phase = sat.carrier_phase_cycles + IfL1Hz * t + sat.doppler_hz * t
        + 0.5 * sat.doppler_rate_hz_s * t * t;
    foreach (sat.step_sample[k]) if (sample + sample_offset >= sat.step_sample[k])
      phase += sat.step_cycles[k];
    return phase;
  endfunction

  function automatic real true_doppler(longint sample);
    return sat.doppler_hz + sat.doppler_rate_hz_s * true_time(sample);
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real wrap_real(real value, real span);
    real folded;
    folded = value - span * $floor(value / span);
    if (folded >= span / 2.0) folded -= span;
    return folded;
  endfunction

  function automatic real replica_code(nco_state_t nco);
    return real'(nco.code_period) * CaLength + real'(nco.code_chip)
        + real'(nco.code_frac) / 4294967296.0;
  endfunction

  function automatic real replica_carrier(nco_state_t nco);
    return real'(nco.carr_int) + real'(nco.carr_frac) / 4294967296.0;
  endfunction

  // code error in chip at the sample of a write-back, positive when the replica is ahead
  function automatic real code_error(writeback_t wb);
    longint sample;
    sample = 256 * (longint'(wb.block) + 1);
    return wrap_real(replica_code(wb.dyn.nco) - true_code(sample), real'(CaLength));
  endfunction

  // loop and lock programming
  task automatic write_gain(int set, hwk_model_be_pkg::gain_e which, int value, int shift);
    logic [31:0] word;
    word = (32'(shift) << 16) | (32'(value) & 32'h0000_FFFF);
    expect_write(RegCoefBase + 16'(32 * set + 4 * int'(which)), word, RespOkay,
                 $sformatf("COEF set %0d gain %0d", set, which));
    be_cfg.coef[set][which] = word;
  endtask

  // The tracking set is a third-order PLL with three real poles at 40 rad/s (K1 0.12, K2 4.8e-3
  // and K3 6.4e-5 per ms), because the usual 18 Hz design leaves a 0.3 s tail after pull-in.
  // The pull-in set is a second-order PLL (K1 0.15) with an FLL that removes a quarter of the
  // frequency error per dump. The FLL also sees the proportional PLL step, so C2 carries 0.0485
  // to leave 0.011 net. Both sets use a critically damped carrier-aided DLL (K1 0.125 and K2
  // 0.0039 per ms), because a weaker code integrator holds its pull-in charge as a code bias.
  task automatic program_loops(int cn0_window, int pll_on, int bs_min, int bs_margin,
                               int bs_length);
    void'($value$plusargs("cn0_window=%d", cn0_window));
    void'($value$plusargs("pll_on=%d", pll_on));
    void'($value$plusargs("bs_min=%d", bs_min));
    void'($value$plusargs("bs_length=%d", bs_length));
    l1_if = int'(longint'(IfL1Hz / SampleRateHz * 4294967296.0));
    expect_write(RegL1IfRate, l1_if, RespOkay, "L1_IF_RATE");
    be_cfg.l1_if_rate = l1_if;

    for (int set = 0; set < 2; set++) begin
      write_gain(set, hwk_model_be_pkg::GainC1, set == 0 ? 614 : 492, 10);
      write_gain(set, hwk_model_be_pkg::GainC2, set == 0 ? 199 : 315, set == 0 ? 10 : 14);
      write_gain(set, hwk_model_be_pkg::GainC3, set == 1 ? 268 : 0, 20);
      write_gain(set, hwk_model_be_pkg::GainF2, set == 0 ? 1024 : 0, 10);
      write_gain(set, hwk_model_be_pkg::GainF3, 0, 0);
      write_gain(set, hwk_model_be_pkg::GainD1, 512, 10);
      write_gain(set, hwk_model_be_pkg::GainD2, 256, 14);
    end

    expect_write(RegLockPllCount, (32'd10 << 8) | 32'(pll_on), RespOkay, "LOCK_PLL_COUNT");
    be_cfg.pll_on  = pll_on;
    be_cfg.pll_off = 10;
    expect_write(RegLockCn0Win, 32'(cn0_window), RespOkay, "LOCK_CN0_WIN");
    be_cfg.cn0_window = cn0_window;
    expect_write(RegLockBsMin, 32'(bs_min), RespOkay, "LOCK_BS_MIN");
    be_cfg.bs_min = bs_min;
    expect_write(RegLockBsCtrl, (32'(bs_length) << 8) | 32'(bs_margin), RespOkay,
                 "LOCK_BS_CTRL");
    be_cfg.bs_margin  = bs_margin;
    be_cfg.bs_int_len = bs_length;

    ring_base = {8'h20, 32'h0010_0000};
    expect_write(RegMeasBaseLo, ring_base[31:0], RespOkay, "MEAS_BASE_LO");
    expect_write(RegMeasBaseHi, 32'(ring_base[39:32]), RespOkay, "MEAS_BASE_HI");
    expect_write(RegMeasSize, RingSize, RespOkay, "MEAS_SIZE");
    expect_write(RegMeasRd, 32'd0, RespOkay, "MEAS_RD");
    expect_write(RegMeasCtrl, 32'd1, RespOkay, "MEAS_CTRL enable");
  endtask

  function automatic hwk_env_sat new_sat(real cn0);
    hwk_env_sat item;
    item = new();
    item.prn = 1 + rng.below(32);
    item.doppler_hz = real'(rng.range(-3000, 3000));
    item.code_phase_chips = real'(rng.below(1023 * 64)) / 64.0;
    item.carrier_phase_cycles = rng.uniform();
    item.cn0_dbhz = cn0;
    return item;
  endfunction

  // alternating data bits put a sign change on every bit edge
  function automatic void alternate_bits(hwk_env_sat item);
    item.with_data = 1'b1;
    item.nav_bits = new[2];
    item.nav_bits[0] = 1'b0;
    item.nav_bits[1] = 1'b1;
  endfunction

  // stage one C/A channel with the given carrier and code errors against the truth
  task automatic start_tracking(real carrier_error_hz, real code_error_chips);
    longint round;
    longint start;
    real    position;
    int     chan;

    // a held channel on another PRN makes the ring stream that finds sample index 0
    chan = int'(rng.below(NumL1Channels));
    current_round(round);
    guide_cfg = new_ca((chan + 1) % NumL1Channels, round + 4, 0.0, 0.0);
    guide_cfg.prn = sat.prn % 32 + 1;
    guide_cfg.set_code_state();
    start_channel(guide_cfg);
    checking = 1'b1;
    align();
    current_round(round);
    start = round + 4;
    position = true_code(256 * start) + code_error_chips;
    position = position - real'(CaLength) * $floor(position / real'(CaLength));
    track_cfg = new_ca(chan, start, true_doppler(256 * start)
                       + carrier_error_hz, position);
    track_cfg.prn = sat.prn;
    track_cfg.early_spacing = 512;
    track_cfg.very_early_spacing = 1024;
    track_cfg.int_len = 1;
    track_cfg.hold = 1'b0;
    track_cfg.coef_set = 0;
    track_cfg.set_code_state();
    $display("start %s, offset %0d, carrier error %0.1f Hz, code error %0.3f chip",
             track_cfg.describe(), sample_offset, carrier_error_hz, code_error_chips);
    first_epoch = 256 * (start + 4) + longint'(rng.below(256));
    enable_epochs(first_epoch, EpochPeriod);
    start_channel(track_cfg);
  endtask

  int traced = 0;

  // background checking can lag, so the waits also advance the model
  function automatic void keep_up();
    collect();
    feed_model(longint'(dut.round) + 1);
    sb.compare();
    if (track_cfg != null && $test$plusargs("trace")) begin
      int chan;
      chan = int'(track_cfg.chan);
      for (; traced < dump_infos[chan].size(); traced++) begin
        hwk_model_be_pkg::dump_info_t info;
        info = dump_infos[chan][traced];
        $display("dump block %0d: e_p %0d e_f %0d e_c %0d state %0d pl %0d cl %0d doppler %0.2f",
                 info.effective_block, info.phase_err, info.freq_err, info.code_err,
                 info.lock_out.flags.state, info.lock_out.flags.phase_lock,
                 info.lock_out.flags.code_lock, real'(info.rates.carr_rate - l1_if)
                 * SampleRateHz / 4294967296.0 - true_doppler(256 * longint'(info.effective_block)));
      end
    end
  endfunction

  // let the signal run, keeping the ring drained
  task automatic run_until(longint block);
    logic [31:0] value;
    step_name = $sformatf("running to round %0d", block);
    while (longint'(dut.round) < block) begin
      wait_cycles(30000);
      keep_up();
      host.read_value(RegMeasWr, value);
      expect_write(RegMeasRd, value, RespOkay, "MEAS_RD");
    end
  endtask

  function automatic lock_out_t last_lock();
    lock_out_t none;
    int chan;
    chan = int'(track_cfg.chan);
    none = '0;
    if (dump_infos[chan].size() == 0) return none;
    return dump_infos[chan][$].lock_out;
  endfunction

  // wait until the model has held PLL for the given number of dumps
  task automatic wait_pll(int dumps, longint limit_block, output longint lock_block,
                         input bit code_only = 1'b0);
    int chan;
    chan = int'(track_cfg.chan);
    lock_block = -1;
    step_name = "waiting for PLL";
    while (longint'(dut.round) < limit_block) begin
      int run;
      wait_cycles(4096);
      keep_up();
      run = 0;
      for (int k = dump_infos[chan].size() - 1; k >= 0; k--) begin
        if (code_only ? !dump_infos[chan][k].lock_out.flags.code_lock
            : dump_infos[chan][k].lock_out.flags.state != LockPll) break;
        run++;
      end
      if (run >= dumps) begin
        lock_block = longint'(dump_infos[chan][$].effective_block);
        return;
      end
    end
  endtask

  // every record in the ring against the record that the model builds
  function automatic void check_records(output record_words_t last_words);
    foreach (last_words[k]) last_words[k] = '0;
    foreach (u_mem.completed[k]) begin
      record_words_t words;
      record_words_t want;
      longint        sample;
      int            chan;
      if (u_mem.completed[k].resp != RespOkay) continue;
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
                                     model_fields[key(chan, sample)], ModeCa, 1'b1, 1'b0, 1'b0,
                                     words[7][31:0], want);
      for (int word = 0; word < 8; word++) begin
        if (words[word] !== want[word]) begin
          note_error($sformatf("record ch%0d epoch %0d word %0d: %h, expected %h", chan, sample,
                               word, words[word], want[word]));
        end
      end
      records_checked++;
      if (chan == int'(track_cfg.chan)) last_words = words;
      $display("record ch%0d epoch %0d: state %0d pl %0d cl %0d bs %0d slip %0d cn0 %0.2f dB-Hz",
               chan, sample, words[6][33:32], words[6][25], words[6][26], words[6][27],
               words[6][28], real'(words[5][63:48]) / 256.0);
    end
  endfunction

  // final nco against the truth: frequency, code and bit edge
  function automatic void check_track(real max_hz, real max_chips, bit want_bit_sync);
    writeback_t wb;
    longint     sample;
    real        freq_error;
    real        edge_error;
    hwk_model_be_pkg::dump_info_t info;
    int         chan;
    chan = int'(track_cfg.chan);
    if (wb_log[chan].size() == 0 || dump_infos[chan].size() == 0) begin
      note_error("no write-backs or dumps of the tracking channel");
      return;
    end
    wb = wb_log[chan][$];
    sample = 256 * (longint'(wb.block) + 1);
    info = dump_infos[chan][$];
    freq_error = real'(info.rates.carr_rate - l1_if) * SampleRateHz / 4294967296.0
        - true_doppler(sample);
    $display("final: carrier %0.3f Hz, code %0.4f chip, code rate %0.4f chip/s, period %0d",
             freq_error, code_error(wb), (real'(info.rates.code_rate) - 268435456.0)
             * SampleRateHz / 4294967296.0 - true_doppler(sample) / L1CyclesPerChip,
             wb.dyn.nco.code_period);
    $display("final rates: carrier %h code %h, aiding %0d, code integrator %0d",
             info.rates.carr_rate, info.rates.code_rate,
             ((longint'(signed'(info.rates.carr_rate)) - longint'(l1_if)) * 2788940) >>> 32,
             be.state[chan].code_int >>> 16);
    if (magnitude(freq_error) > max_hz) note_error($sformatf("carrier error %0.2f Hz", freq_error));
    if (magnitude(code_error(wb)) > max_chips) note_error($sformatf("code error %0.4f chip",
                                                               code_error(wb)));
    if (want_bit_sync) begin
      edge_error = wrap_real(replica_code(wb.dyn.nco) - true_code(sample),
                             real'(CaLength * CaPeriodsPerBit));
      if (magnitude(edge_error) > 0.5) begin
        note_error($sformatf("bit sync off the data edge by %0.2f ms",
                             edge_error / real'(CaLength)));
      end
    end
  endfunction

  // pull-in, lock, bit sync and bit-exact dumps, latches and records
  task automatic test_closed_loop();
    real           carrier_error;
    real           code_error_chips;
    int            blocks;
    longint        start;
    record_words_t words;
    lock_out_t lock;

    if (!$value$plusargs("carrier_error=%f", carrier_error)) carrier_error = 200.0;
    if (!$value$plusargs("code_error=%f", code_error_chips)) code_error_chips = 0.3;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 2700;
    if (rng.chance(50)) carrier_error = -carrier_error;
    if (rng.chance(50)) code_error_chips = -code_error_chips;
    u_rf.set_ratio(4.0);
    sat = new_sat(55.0);
    alternate_bits(sat);
    gen.add(sat);
    reset_all();
    program_loops(2, 4, 1, 1, 2);
    start_tracking(carrier_error, code_error_chips);
    start = longint'(track_cfg.start_block);
    run_until(start + blocks);
    settle(start + blocks);

    check_records(words);
    lock = last_lock();
    $display("model lock: state %0d pl %0d cl %0d bs %0d cn0 %0.2f dB-Hz", lock.flags.state,
             lock.flags.phase_lock, lock.flags.code_lock, lock.flags.bit_sync,
             real'(lock.cn0) / 256.0);
    if (lock.flags.state != LockPll || !lock.flags.code_lock || !lock.flags.bit_sync) begin
      note_error($sformatf("no lock after %0d blocks: state %0d cl %0d bs %0d", blocks,
                           lock.flags.state, lock.flags.code_lock, lock.flags.bit_sync));
    end
    if (words[6][33:32] != 2'(LockPll) || !words[6][26] || !words[6][27]) begin
      note_error($sformatf("last record shows no lock: state %0d cl %0d bs %0d", words[6][33:32],
                           words[6][26], words[6][27]));
    end
    check_track(5.0, 0.05, 1'b1);
    if (records_checked < 2) note_error($sformatf("only %0d records compared", records_checked));
    if (sb.dumps_checked < blocks / 64 / 2) begin
      note_error($sformatf("only %0d dumps compared", sb.dumps_checked));
    end
  endtask

  // A carrier step past the Costas capture range raises slip in the next record. Later records
  // can carry slip again when the step also drops the PLL, so only the model checks those.
  task automatic test_slip();
    int            blocks;
    real           step;
    longint        lock_block;
    longint        step_sample;
    longint        slip_epoch;
    longint        end_block;
    record_words_t words;
    int            flagged;

    if (!$value$plusargs("step=%f", step)) step = 0.3;
    u_rf.set_ratio(4.0);
    sat = new_sat(55.0);
    gen.add(sat);
    reset_all();
    program_loops(2, 4, 255, 1, 20);
    start_tracking(50.0, 0.1);
    wait_pll(3, longint'(track_cfg.start_block) + 3000, lock_block);
    if (lock_block < 0) begin
      note_error("no PLL before the phase step");
      return;
    end

    // put the step at least 3 ms ahead of the next epoch
    step_sample = longint'(gen.hist_l1.size()) - sample_offset + 4096;
    slip_epoch = first_epoch + ((step_sample - first_epoch) / EpochPeriod + 1) * EpochPeriod;
    if (slip_epoch - step_sample < 3 * 16368) begin
      step_sample += 4 * 16368;
      slip_epoch += EpochPeriod;
    end
    sat.add_phase_step(step_sample + sample_offset, step);
    $display("PLL from block %0d, step of %0.2f cycle at sample %0d, epoch %0d", lock_block,
             step, step_sample, slip_epoch);
    end_block = (slip_epoch + EpochPeriod) / 256 + 4;
    run_until(end_block);
    settle(end_block);

    check_records(words);
    flagged = 0;
    foreach (u_mem.completed[k]) begin
      longint sample;
      bit     slip;
      if (u_mem.completed[k].resp != RespOkay) continue;
      if (int'(u_mem.completed[k].data[6][5:0]) != int'(track_cfg.chan)) continue;
      sample = longint'(u_mem.completed[k].data[0]);
      slip = u_mem.completed[k].data[6][28];
      if (sample == slip_epoch && !slip) begin
        note_error($sformatf("record of epoch %0d after the step at %0d has no slip", sample,
                             step_sample));
      end
      if (sample == slip_epoch) flagged++;
      if (sample > 256 * lock_block && sample < step_sample && slip) begin
        note_error($sformatf("record of epoch %0d before the step has slip", sample));
      end
    end
    if (flagged != 1) note_error($sformatf("%0d records of the slip epoch %0d", flagged,
                                           slip_epoch));
  endtask

  // carrier and code error in steady state, against the acceptance figures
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

  task automatic run_test();
    case (test_name)
      "closed_loop": test_closed_loop();
      "slip": test_slip();
      "steady": test_steady();
      "code_bias": test_code_bias();
      "cn0": test_cn0();
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase
  endtask
