  typedef hwk_model_be_pkg::record_words_t record_words_t;

  localparam logic [15:0] RegCoefBase = 16'h0800;
  localparam logic [15:0] RegL2IfRate = 16'h0900;
  localparam logic [15:0] RegLockPllCount = 16'h0A08;
  localparam logic [15:0] RegLockCn0Win = 16'h0A0C;
  localparam logic [15:0] RegLockBsMin = 16'h0A18;
  localparam logic [15:0] RegLockBsCtrl = 16'h0A1C;
  localparam int unsigned EpochPeriod = 163680;
  localparam int unsigned RingSize = 64;
  localparam real TwoPi = 6.283185307179586;

  hwk_env_sat      sat;
  hwk_env_sat      sat_l2;
  hwk_env_chan_cfg l2_cfg;
  int              l2_if;
  int              aid_checked = 0;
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
        + (sat.doppler_hz * t + 0.5 * sat.doppler_rate_hz_s * t * t) / L1CyclesPerChip
        - (sat.iono_chips + sat.iono_rate_chips_s * t);
  endfunction

  function automatic real true_carrier(longint sample);
    real t;
    real phase;
    t = true_time(sample);
    phase = sat.carrier_phase_cycles + IfL1Hz * t + sat.doppler_hz * t
        + 0.5 * sat.doppler_rate_hz_s * t * t
        + (sat.iono_chips + sat.iono_rate_chips_s * t) * L1CyclesPerChip;
    foreach (sat.step_sample[k]) if (sample + sample_offset >= sat.step_sample[k])
      phase += sat.step_cycles[k];
    return phase;
  endfunction

  function automatic real true_doppler(longint sample);
    return sat.doppler_hz + sat.doppler_rate_hz_s * true_time(sample)
        + sat.iono_rate_chips_s * L1CyclesPerChip;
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
  task automatic start_tracking(real carrier_error_hz, real code_error_chips,
                                bit with_epochs = 1'b1);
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
    if (with_epochs) enable_epochs(first_epoch, EpochPeriod);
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

  function automatic chan_mode_e record_mode(int chan, longint sample);
    hwk_env_chan_cfg cfg;
    cfg = cfg_for(chan, sample >> OffsetW);
    if (cfg == null) return ModeCa;
    return chan_mode_e'(cfg.mode);
  endfunction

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
                                     model_fields[key(chan, sample)], record_mode(chan, sample),
                                     1'b1, 1'b0, 1'b0, words[7][31:0], want);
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

  // An epoch at offset 40 and a dump near offset 200 of the same block. The period of 16 ms is a
  // whole number of both blocks and code periods, so every later epoch repeats the case.
  task automatic test_epoch_before_dump();
    localparam longint Period = 16 * 16368;
    int     epochs;
    int     chan;
    int     cases;
    longint round;
    longint dump_sample;
    longint target;
    longint end_block;
    record_words_t words;

    if (!$value$plusargs("epochs=%d", epochs)) epochs = 2;
    u_rf.set_ratio(4.0);
    sat = new_sat(50.0);
    sat.doppler_hz = 0.0;
    gen.add(sat);
    reset_all();
    program_loops(2, 4, 1, 1, 2);
    start_tracking(0.0, 0.0, 1'b0);
    chan = int'(track_cfg.chan);

    step_name = "waiting for the first dumps";
    while (model_dumps[chan].size() < 2) begin
      wait_cycles(4096);
      keep_up();
    end
    dump_sample = 256 * longint'(model_dumps[chan][$].entry.block)
        + longint'(model_dumps[chan][$].entry.offset);
    current_round(round);
    target = dump_sample;
    while (target < 256 * (round + 12) || target % 256 < 192 || target % 256 >= 208) begin
      target += 16368;
    end
    first_epoch = 256 * (target / 256) + 40;
    $display("last dump at %0d, epochs from %0d every %0d samples, dump expected at %0d",
             dump_sample, first_epoch, Period, target);
    enable_epochs(first_epoch, Period);
    end_block = (first_epoch + (epochs - 1) * Period) / 256 + 4;
    run_until(end_block);
    settle(end_block);
    check_records(words);

    // count the records whose block holds a later dump of the channel
    cases = 0;
    foreach (u_mem.completed[k]) begin
      longint sample;
      if (u_mem.completed[k].resp != RespOkay) continue;
      if (int'(u_mem.completed[k].data[6][5:0]) != chan) continue;
      sample = longint'(u_mem.completed[k].data[0]);
      foreach (model_dumps[chan][j]) begin
        longint at;
        at = 256 * longint'(model_dumps[chan][j].entry.block)
            + longint'(model_dumps[chan][j].entry.offset);
        if (at > sample && at / 256 == sample / 256) begin
          $display("epoch %0d (offset %0d) and dump %0d (offset %0d) in block %0d", sample,
                   sample % 256, at, at % 256, sample / 256);
          cases++;
        end
      end
    end
    if (cases < epochs) note_error($sformatf("%0d of %0d epochs had a later dump in their block",
                                             cases, epochs));
    if (records_checked < epochs) note_error($sformatf("only %0d records compared",
                                                       records_checked));
  endtask

  // L2 twin of the L1 satellite, with the same Doppler scaled by 60/77
  function automatic hwk_env_sat new_l2_sat(hwk_env_sat l1_sat);
    hwk_env_sat item;
    item = new();
    item.l2 = 1'b1;
    item.prn = l1_sat.prn;
    item.doppler_hz = l1_sat.doppler_hz * 60.0 / 77.0;
    item.doppler_rate_hz_s = l1_sat.doppler_rate_hz_s * 60.0 / 77.0;
    item.code_phase_chips = real'(rng.below(2 * ClLength)) + real'(rng.below(64)) / 64.0;
    item.carrier_phase_cycles = rng.uniform();
    item.cn0_dbhz = l1_sat.cn0_dbhz;
    item.cm_reset = 27'(rng.next32() | 1);
    item.cl_reset = 27'(rng.next32() | 2);
    return item;
  endfunction

  function automatic real true_code_l2(longint sample);
    real t;
    t = true_time(sample);
    return sat_l2.code_phase_chips + ChipRateHz * t
        + (sat_l2.doppler_hz * t + 0.5 * sat_l2.doppler_rate_hz_s * t * t) / L2CyclesPerChip
        - (sat_l2.iono_chips + sat_l2.iono_rate_chips_s * t);
  endfunction

  function automatic real true_doppler_l2(longint sample);
    return sat_l2.doppler_hz + sat_l2.doppler_rate_hz_s * true_time(sample)
        + sat_l2.iono_rate_chips_s * L2CyclesPerChip;
  endfunction

  function automatic real replica_code_l2(nco_state_t nco);
    return real'(nco.code_period) * L2CompositeLength + real'(nco.code_chip)
        + real'(nco.code_frac) / 4294967296.0;
  endfunction

  // L2 code error in composite chips at a write-back, positive when the replica is ahead
  function automatic real code_error_l2(writeback_t wb);
    longint sample;
    sample = 256 * (longint'(wb.block) + 1);
    return wrap_real(replica_code_l2(wb.dyn.nco) - true_code_l2(sample), 2.0 * ClLength);
  endfunction

  function automatic real rate_hz(int rate);
    return real'(rate) * SampleRateHz / 4294967296.0;
  endfunction

  // The L2 sets are the same second-order PLL and carrier-aided DLL in both lock states, scaled
  // for 20 ms dumps (K1 0.3 and K2 0.03 per dump for the carrier, 0.25 and 0.016 for the code).
  task automatic program_l2_loops(int code_gain = 410);
    l2_if = int'(longint'(IfL2Hz / SampleRateHz * 4294967296.0));
    expect_write(RegL2IfRate, l2_if, RespOkay, "L2_IF_RATE");
    be_cfg.l2_if_rate = l2_if;
    for (int set = 2; set < 4; set++) begin
      write_gain(set, hwk_model_be_pkg::GainC1, 492, 13);
      write_gain(set, hwk_model_be_pkg::GainC2, 315, 20);
      write_gain(set, hwk_model_be_pkg::GainC3, 0, 0);
      write_gain(set, hwk_model_be_pkg::GainF2, 0, 0);
      write_gain(set, hwk_model_be_pkg::GainF3, 0, 0);
      write_gain(set, hwk_model_be_pkg::GainD1, code_gain, 13);
      write_gain(set, hwk_model_be_pkg::GainD2, 168, 20);
    end
  endtask

  // stage an L2 channel on the truth of sat_l2 with the given errors
  task automatic start_l2(int unsigned chan, longint start, chan_mode_e mode, bit aided,
                          real carrier_error_hz, real code_error_chips);
    real position;
    real doppler;
    l2_cfg = new_cm(chan, start, 0.0);
    l2_cfg.mode = mode;
    l2_cfg.prn = sat_l2.prn;
    l2_cfg.cm_reset = 32'(sat_l2.cm_reset);
    l2_cfg.cl_reset = 32'(sat_l2.cl_reset);
    l2_cfg.early_spacing = 512;
    l2_cfg.very_early_spacing = 1024;
    l2_cfg.hold = 1'b0;
    l2_cfg.coef_set = 1;
    l2_cfg.aid_en = aided;
    doppler = true_doppler_l2(256 * start);
    if (aided) doppler -= true_doppler(256 * start) * 60.0 / 77.0;
    l2_cfg.carr_rate = int'(longint'((IfL2Hz + doppler + carrier_error_hz) / SampleRateHz
                                     * 4294967296.0));
    doppler = true_doppler_l2(256 * start);
    l2_cfg.code_rate = int'(longint'((ChipRateHz + doppler / L2CyclesPerChip) / SampleRateHz
                                     * 4294967296.0));
    position = true_code_l2(256 * start) + code_error_chips;
    position = position - 2.0 * ClLength * $floor(position / (2.0 * ClLength));
    l2_cfg.code_chip = int'($floor(position)) % L2CompositeLength;
    l2_cfg.code_period = int'($floor(position / real'(L2CompositeLength))) % CmPeriodsPerCl;
    l2_cfg.code_frac = int'(longint'((position - $floor(position)) * 4294967296.0));
    l2_cfg.set_code_state();
    $display("start %s, aided %0d, carrier error %0.2f Hz, code error %0.3f chip",
             l2_cfg.describe(), aided, carrier_error_hz, code_error_chips);
    start_channel(l2_cfg);
  endtask

  // aided L2 rates against the L1 rate in force at every pair of epoch latches
  function automatic void check_aiding(int l1_chan);
    latch_t l1_latches[longint];
    foreach (latch_log[k]) begin
      if (latch_log[k].kind == LatchEpoch && int'(latch_log[k].chan) == l1_chan) begin
        l1_latches[longint'(latch_log[k].sample)] = latch_log[k];
      end
    end
    foreach (latch_log[k]) begin
      latch_t l2;
      latch_t l1;
      longint doppler;
      longint split;
      l2 = latch_log[k];
      if (l2.kind != LatchEpoch || int'(l2.chan) != l1_chan + NumL1Channels) continue;
      if (!l2.rates.aid_en || !l1_latches.exists(longint'(l2.sample))) continue;
      l1 = l1_latches[longint'(l2.sample)];
      doppler = longint'(signed'(l1.rates.carr_rate)) - longint'(l1_if);
      split = 77 * longint'(signed'(l2.rates.aid_q)) + longint'(l2.rates.aid_r);
      if (60 * doppler != split || l2.rates.aid_r > 76) begin
        note_error($sformatf("epoch %0d: L2 aiding q %0d r %0d for L1 Doppler %0d (60 D = %0d)",
                             l2.sample, signed'(l2.rates.aid_q), l2.rates.aid_r, doppler,
                             60 * doppler));
      end
      aid_checked++;
    end
  endfunction

  // model-side invariant at every L1 dump that wrote its partner
  function automatic void check_aiding_dumps(int l1_chan);
    foreach (dump_infos[l1_chan][k]) begin
      hwk_model_be_pkg::dump_info_t info;
      info = dump_infos[l1_chan][k];
      if (!info.aid_wrote) continue;
      if (60 * (longint'(signed'(info.rates.carr_rate)) - longint'(l1_if))
          != 77 * longint'(signed'(info.aid_rates.aid_q)) + longint'(info.aid_rates.aid_r)) begin
        note_error($sformatf("model aiding at block %0d breaks 60/77", info.effective_block));
      end
    end
  endfunction

  // L1 and L2 of one satellite; the L1 channel locks first, then the aided CM channel starts
  task automatic start_pair(real cn0, real l2_carrier_error, real l2_code_error, bit aided,
                            chan_mode_e l2_mode = ModeCm);
    longint lock_block;
    longint round;
    sat = new_sat(cn0);
    sat_l2 = new_l2_sat(sat);
    gen.add(sat);
    gen.add(sat_l2);
    reset_all();
    program_loops(2, 4, 255, 1, 20);
    program_l2_loops();
    start_tracking(5.0, 0.05);
    wait_pll(3, longint'(track_cfg.start_block) + 64 * 200, lock_block);
    if (lock_block < 0) begin
      note_error("no L1 PLL");
      return;
    end
    current_round(round);
    start_l2(track_cfg.chan + NumL1Channels, round + 4, l2_mode, aided, l2_carrier_error,
             l2_code_error);
  endtask

  // final L2 state against the truth
  function automatic void check_l2_track(real max_hz, real max_chips);
    int chan;
    writeback_t wb;
    hwk_model_be_pkg::dump_info_t info;
    real total;
    chan = int'(l2_cfg.chan);
    if (wb_log[chan].size() == 0 || dump_infos[chan].size() == 0) begin
      note_error("no write-backs or dumps of the L2 channel");
      return;
    end
    wb = wb_log[chan][$];
    info = dump_infos[chan][$];
    total = rate_hz(int'(info.rates.carr_rate) - l2_if);
    if (info.rates.aid_en) total += (real'(signed'(info.rates.aid_q))
                                     + real'(info.rates.aid_r) / 77.0) * SampleRateHz / 4294967296.0;
    total -= true_doppler_l2(256 * (longint'(info.effective_block)));
    $display("L2 final: carrier %0.3f Hz, code %0.4f chip, state %0d pl %0d cl %0d", total,
             code_error_l2(wb), info.lock_out.flags.state, info.lock_out.flags.phase_lock,
             info.lock_out.flags.code_lock);
    if (magnitude(total) > max_hz) note_error($sformatf("L2 carrier error %0.3f Hz", total));
    if (magnitude(code_error_l2(wb)) > max_chips) begin
      note_error($sformatf("L2 code error %0.4f chip", code_error_l2(wb)));
    end
  endfunction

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

  // total carrier rate of a channel over one block, from consecutive write-backs
  function automatic real block_rate_hz(int chan, longint block);
    writeback_t earlier;
    writeback_t later;
    bit found_before;
    bit found_after;
    logic [63:0] advance;
    found_before = 1'b0;
    found_after = 1'b0;
    foreach (wb_log[chan][k]) begin
      if (longint'(wb_log[chan][k].block) == block - 1) begin
        earlier = wb_log[chan][k];
        found_before = 1'b1;
      end
      if (longint'(wb_log[chan][k].block) == block) begin
        later = wb_log[chan][k];
        found_after = 1'b1;
      end
    end
    if (!found_before || !found_after) return 0.0;
    advance = {later.dyn.nco.carr_int, later.dyn.nco.carr_frac}
        - {earlier.dyn.nco.carr_int, earlier.dyn.nco.carr_frac};
    return real'(longint'(advance)) / 256.0 * SampleRateHz / 4294967296.0;
  endfunction

  // the L2 carrier rate must not step at the block where aiding turns off or on
  function automatic void check_no_step(int chan, longint block, string what);
    real earlier;
    real later;
    earlier = block_rate_hz(chan, block - 1);
    later = block_rate_hz(chan, block);
    $display("%s at block %0d: L2 rate %0.4f Hz before, %0.4f Hz after", what, block,
             earlier - IfL2Hz, later - IfL2Hz);
    if (earlier == 0.0 || later == 0.0) note_error($sformatf("%s: no write-backs around block %0d",
                                                             what, block));
    else if (magnitude(later - earlier) > 0.01) begin
      note_error($sformatf("%s: L2 rate steps by %0.4f Hz at block %0d", what, later - earlier,
                           block));
    end
  endfunction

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

  function automatic real true_carrier_l2(longint sample);
    real t;
    t = true_time(sample);
    return sat_l2.carrier_phase_cycles + IfL2Hz * t + sat_l2.doppler_hz * t
        + 0.5 * sat_l2.doppler_rate_hz_s * t * t
        + (sat_l2.iono_chips + sat_l2.iono_rate_chips_s * t) * L2CyclesPerChip;
  endfunction

  // carrier and code errors of one channel over its epoch latches in a window
  function automatic void latch_errors(int chan, bit l2, longint first, longint last,
                                       output real carrier_rms, output real carrier_worst,
                                       output real code_rms, output real code_worst,
                                       output int count);
    real sum_cos[2];
    real sum_sin[2];
    real constant;
    int  sign;
    foreach (sum_cos[k]) begin
      sum_cos[k] = 0.0;
      sum_sin[k] = 0.0;
    end
    foreach (latch_log[k]) begin
      real truth;
      if (latch_log[k].kind != LatchEpoch || int'(latch_log[k].chan) != chan) continue;
      if (longint'(latch_log[k].sample) < first || longint'(latch_log[k].sample) >= last) continue;
      truth = l2 ? true_carrier_l2(longint'(latch_log[k].sample))
          : true_carrier(longint'(latch_log[k].sample));
      for (int s = 0; s < 2; s++) begin
        real difference;
        difference = replica_carrier(latch_log[k].nco) - (s == 0 ? 1.0 : -1.0) * truth;
        sum_cos[s] += $cos(2.0 * TwoPi * difference);
        sum_sin[s] += $sin(2.0 * TwoPi * difference);
      end
    end
    sign = ($sqrt(sum_cos[0] ** 2 + sum_sin[0] ** 2) >= $sqrt(sum_cos[1] ** 2 + sum_sin[1] ** 2))
        ? 0 : 1;
    constant = $atan2(sum_sin[sign], sum_cos[sign]) / (2.0 * TwoPi);
    carrier_rms = 0.0;
    carrier_worst = 0.0;
    code_rms = 0.0;
    code_worst = 0.0;
    count = 0;
    foreach (latch_log[k]) begin
      longint sample;
      real    deviation;
      real    code;
      if (latch_log[k].kind != LatchEpoch || int'(latch_log[k].chan) != chan) continue;
      sample = longint'(latch_log[k].sample);
      if (sample < first || sample >= last) continue;
      deviation = wrap_real(replica_carrier(latch_log[k].nco) - (sign == 0 ? 1.0 : -1.0)
                            * (l2 ? true_carrier_l2(sample) : true_carrier(sample)) - constant,
                            0.5);
      code = l2 ? wrap_real(replica_code_l2(latch_log[k].nco) - true_code_l2(sample),
                            2.0 * ClLength)
          : wrap_real(replica_code(latch_log[k].nco) - true_code(sample), real'(CaLength));
      carrier_rms += deviation ** 2;
      code_rms += code ** 2;
      if (magnitude(deviation) > carrier_worst) carrier_worst = magnitude(deviation);
      if (magnitude(code) > code_worst) code_worst = magnitude(code);
      count++;
    end
    if (count > 0) begin
      carrier_rms = $sqrt(carrier_rms / count);
      code_rms = $sqrt(code_rms / count);
    end
  endfunction

  // code minus carrier of a latch in chips, with the nominal IF and chip rate taken out
  function automatic real code_minus_carrier(latch_t latch, bit l2);
    real code;
    real carrier;
    real seconds;
    seconds = real'(latch.sample) / SampleRateHz;
    code = (l2 ? replica_code_l2(latch.nco) : replica_code(latch.nco)) - ChipRateHz * seconds;
    carrier = replica_carrier(latch.nco) - (l2 ? IfL2Hz : IfL1Hz) * seconds;
    return code - carrier / (l2 ? L2CyclesPerChip : L1CyclesPerChip);
  endfunction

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

  function automatic real injected_total(longint first, longint last);
    return 2.0 * (sat_l2.iono_rate_chips_s - sat.iono_rate_chips_s)
        * real'(last - first) / SampleRateHz;
  endfunction

  task automatic run_test();
    case (test_name)
      "closed_loop": test_closed_loop();
      "slip": test_slip();
      "steady": test_steady();
      "code_bias": test_code_bias();
      "cn0": test_cn0();
      "epoch_before_dump": test_epoch_before_dump();
      "l2_lock": test_l2_lock();
      "l2_aid_switch": test_l2_aid_switch();
      "l2_code_bias": test_l2_code_bias();
      "tec": test_tec();
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase
  endtask
