  // out-of-line helpers as in the harness, none of them drives a DUT input
  /* verilator lint_off IMPURE */
  typedef hwk_model_be_pkg::record_words_t record_words_t;

  localparam int unsigned EpochPeriod = 163680;
  localparam int unsigned RingSize = 64;
  localparam real TwoPi = 6.283185307179586;

  hwk_env_sat      sat;
  hwk_env_sat      sat_l2;
  hwk_env_chan_cfg l2_cfg;
  int              l2_if;
  int              l2_coef_set = 1;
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
    /*verilator no_inline_task*/
    real t;
    t = true_time(sample);
    return sat.code_phase_chips + ChipRateHz * t
        + (sat.doppler_hz * t + 0.5 * sat.doppler_rate_hz_s * t * t) / L1CyclesPerChip
        - (sat.iono_chips + sat.iono_rate_chips_s * t);
  endfunction

  function automatic real true_carrier(longint sample);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    longint sample;
    sample = 256 * (longint'(wb.block) + 1);
    return wrap_real(replica_code(wb.dyn.nco) - true_code(sample), real'(CaLength));
  endfunction

  // loop and lock programming

  // +name=d1:shift:d2:shift writes the code gains D1 and D2 of one set
  task automatic track_code_gains(string name, int set);
    /*verilator no_inline_task*/
    string text;
    int    gains[4];
    if (!$value$plusargs({name, "=%s"}, text)) return;
    if ($sscanf(text, "%d:%d:%d:%d", gains[0], gains[1], gains[2], gains[3]) != 4) begin
      note_error($sformatf("+%s=%s is not d1:shift:d2:shift", name, text));
      return;
    end
    write_gain(set, hwk_model_be_pkg::GainD1, gains[0], gains[1]);
    write_gain(set, hwk_model_be_pkg::GainD2, gains[2], gains[3]);
  endtask

  task automatic write_gain(int set, hwk_model_be_pkg::gain_e which, int value, int shift);
    /*verilator no_inline_task*/
    logic [31:0] word;
    word = (32'(shift) << 16) | (32'(value) & 32'h0000_FFFF);
    expect_write(RegCoefC1 + 16'(32 * set + 4 * int'(which)), word, RespOkay,
                 $sformatf("COEF set %0d gain %0d", set, which));
    be_cfg.coef[set][which] = word;
  endtask

  // The tracking set is a third-order PLL with three real poles at 40 rad/s (K1 0.12, K2 4.8e-3
  // and K3 6.4e-5 per ms), because the usual 18 Hz design leaves a 0.3 s tail after pull-in.
  // The pull-in set is a second-order PLL (K1 0.15) with an FLL that removes a quarter of the
  // frequency error per dump. The FLL also sees the proportional PLL step, so C2 carries 0.0485
  // to leave 0.011 net. Both sets use a critically damped carrier-aided DLL (K1 0.125 and K2
  // 0.0039 per ms), because a weaker code integrator holds its pull-in charge as a code bias.
  // A run can replace the code gains with +l1_d1 and +l1_d2 (shifts 10 and 14), the tracking
  // set's alone with +l1_track_code=d1:shift:d2:shift, and the pull-in FLL with +l1_f2 (shift
  // 10).
  task automatic program_loops(int cn0_window, int pll_on, int bs_min, int bs_margin,
                               int bs_length);
    /*verilator no_inline_task*/
    int code_k1 = 512;
    int code_k2 = 256;
    int pull_fll = 1024;
    void'($value$plusargs("cn0_window=%d", cn0_window));
    void'($value$plusargs("pll_on=%d", pll_on));
    void'($value$plusargs("bs_min=%d", bs_min));
    void'($value$plusargs("bs_length=%d", bs_length));
    void'($value$plusargs("l1_d1=%d", code_k1));
    void'($value$plusargs("l1_d2=%d", code_k2));
    void'($value$plusargs("l1_f2=%d", pull_fll));
    l1_if = int'(longint'(IfL1Hz / SampleRateHz * 4294967296.0));
    expect_write(RegL1IfRate, l1_if, RespOkay, "L1_IF_RATE");
    be_cfg.l1_if_rate = l1_if;

    for (int set = 0; set < 2; set++) begin
      write_gain(set, hwk_model_be_pkg::GainC1, set == 0 ? 614 : 492, 10);
      write_gain(set, hwk_model_be_pkg::GainC2, set == 0 ? 199 : 315, set == 0 ? 10 : 14);
      write_gain(set, hwk_model_be_pkg::GainC3, set == 1 ? 268 : 0, 20);
      write_gain(set, hwk_model_be_pkg::GainF2, set == 0 ? pull_fll : 0, 10);
      write_gain(set, hwk_model_be_pkg::GainF3, 0, 0);
      write_gain(set, hwk_model_be_pkg::GainD1, code_k1, 10);
      write_gain(set, hwk_model_be_pkg::GainD2, code_k2, 14);
    end
    track_code_gains("l1_track_code", 1);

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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    item.with_data = 1'b1;
    item.nav_bits = new[2];
    item.nav_bits[0] = 1'b0;
    item.nav_bits[1] = 1'b1;
  endfunction

  // stage one C/A channel with the given carrier and code errors against the truth
  task automatic start_tracking(real carrier_error_hz, real code_error_chips,
                                bit with_epochs = 1'b1);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    hwk_env_chan_cfg cfg;
    cfg = cfg_for(chan, sample >> OffsetW);
    if (cfg == null) return ModeCa;
    return chan_mode_e'(cfg.mode);
  endfunction

  // every record in the ring against the record that the model builds
  function automatic void check_records(output record_words_t last_words);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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

  // L2 twin of the L1 satellite, with the same Doppler scaled by 60/77
  function automatic hwk_env_sat new_l2_sat(hwk_env_sat l1_sat);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    real t;
    t = true_time(sample);
    return sat_l2.code_phase_chips + ChipRateHz * t
        + (sat_l2.doppler_hz * t + 0.5 * sat_l2.doppler_rate_hz_s * t * t) / L2CyclesPerChip
        - (sat_l2.iono_chips + sat_l2.iono_rate_chips_s * t);
  endfunction

  function automatic real true_doppler_l2(longint sample);
    /*verilator no_inline_task*/
    return sat_l2.doppler_hz + sat_l2.doppler_rate_hz_s * true_time(sample)
        + sat_l2.iono_rate_chips_s * L2CyclesPerChip;
  endfunction

  function automatic real replica_code_l2(nco_state_t nco);
    return real'(nco.code_period) * L2CompositeLength + real'(nco.code_chip)
        + real'(nco.code_frac) / 4294967296.0;
  endfunction

  // L2 code error in composite chips at a write-back, positive when the replica is ahead
  function automatic real code_error_l2(writeback_t wb);
    /*verilator no_inline_task*/
    longint sample;
    sample = 256 * (longint'(wb.block) + 1);
    return wrap_real(replica_code_l2(wb.dyn.nco) - true_code_l2(sample), 2.0 * ClLength);
  endfunction

  function automatic real rate_hz(int rate);
    return real'(rate) * SampleRateHz / 4294967296.0;
  endfunction

  // The L2 sets are the same second-order PLL and carrier-aided DLL in both lock states, scaled
  // for 20 ms dumps (K1 0.3 and K2 0.03 per dump for the carrier, 0.25 and 0.016 for the code).
  // A run can replace the gains with +l2_c1, +l2_c2, +l2_d1 and +l2_d2 (shifts 13, 20, 13, 20),
  // and the code gains of the tracking set 3 alone with +l2_track_code=d1:shift:d2:shift.
  task automatic program_l2_loops(int code_gain = 410, int code_k2 = 168);
    /*verilator no_inline_task*/
    int carrier_k1;
    int carrier_k2;
    carrier_k1 = 492;
    carrier_k2 = 315;
    void'($value$plusargs("l2_c1=%d", carrier_k1));
    void'($value$plusargs("l2_c2=%d", carrier_k2));
    void'($value$plusargs("l2_d1=%d", code_gain));
    void'($value$plusargs("l2_d2=%d", code_k2));
    l2_if = int'(longint'(IfL2Hz / SampleRateHz * 4294967296.0));
    expect_write(RegL2IfRate, l2_if, RespOkay, "L2_IF_RATE");
    be_cfg.l2_if_rate = l2_if;
    for (int set = 2; set < 4; set++) begin
      write_gain(set, hwk_model_be_pkg::GainC1, carrier_k1, 13);
      write_gain(set, hwk_model_be_pkg::GainC2, carrier_k2, 20);
      write_gain(set, hwk_model_be_pkg::GainC3, 0, 0);
      write_gain(set, hwk_model_be_pkg::GainF2, 0, 0);
      write_gain(set, hwk_model_be_pkg::GainF3, 0, 0);
      write_gain(set, hwk_model_be_pkg::GainD1, code_gain, 13);
      write_gain(set, hwk_model_be_pkg::GainD2, code_k2, 20);
    end
    track_code_gains("l2_track_code", 3);
  endtask

  // The CM pull-in set 2 adds an FLL that removes half of the frequency error per dump, and
  // C2 is raised to K2 0.23 per dump to leave 0.08 net of the FLL's share of the proportional
  // step. The phase-lock filter is cut to a shift of 1, because at 3 the large phase errors of
  // the first 20 ms dumps hold the indicator low for about ten dumps after the phase settles.
  // Set 3 keeps the tracking gains of program_l2_loops.
  task automatic program_l2_pull_in();
    /*verilator no_inline_task*/
    int carrier_k1;
    int carrier_k2;
    int fll;
    int pli_shift;
    carrier_k1 = 492;
    carrier_k2 = 2400;
    fll = 1640;
    pli_shift = 1;
    void'($value$plusargs("pull_c1=%d", carrier_k1));
    void'($value$plusargs("pull_c2=%d", carrier_k2));
    void'($value$plusargs("pull_f2=%d", fll));
    void'($value$plusargs("pli_shift=%d", pli_shift));
    write_gain(2, hwk_model_be_pkg::GainC1, carrier_k1, 13);
    write_gain(2, hwk_model_be_pkg::GainC2, carrier_k2, 20);
    write_gain(2, hwk_model_be_pkg::GainF2, fll, 14);
    expect_write(RegLockPli, (32'(pli_shift) << 8) | 32'd205, RespOkay, "LOCK_PLI");
    be_cfg.pli_shift = pli_shift;
    be_cfg.pli_fraction = 205;
  endtask

  // A channel installed directly in CL mode starts anywhere in the whole cycle, so it takes
  // coef_set 2 with a pull-in set 4 of its own (K1 0.3, K2 0.17 and an FLL that removes 0.375
  // of the frequency error per dump), and PLL follows 3 dumps in phase lock instead of 4. A C3
  // in set 4 alone would leave its acceleration integrator ramping the frequency under set 5,
  // which has none, so the set stays second order. Set 5 is a copy of set 3. LOCK_PLL_COUNT is
  // one register for every channel.
  task automatic program_l2_cl_pull_in();
    /*verilator no_inline_task*/
    int carrier_k1;
    int carrier_k2;
    int fll;
    int pll_on;
    carrier_k1 = 492;
    carrier_k2 = 1800;
    fll = 1230;
    pll_on = 3;
    void'($value$plusargs("cl_c1=%d", carrier_k1));
    void'($value$plusargs("cl_c2=%d", carrier_k2));
    void'($value$plusargs("cl_f2=%d", fll));
    void'($value$plusargs("cl_pll_on=%d", pll_on));
    for (int which = 0; which < 7; which++) begin
      expect_write(RegCoefC1 + 16'(32 * 4 + 4 * which), be_cfg.coef[2][which], RespOkay,
                   $sformatf("COEF set 4 gain %0d", which));
      be_cfg.coef[4][which] = be_cfg.coef[2][which];
      expect_write(RegCoefC1 + 16'(32 * 5 + 4 * which), be_cfg.coef[3][which], RespOkay,
                   $sformatf("COEF set 5 gain %0d", which));
      be_cfg.coef[5][which] = be_cfg.coef[3][which];
    end
    write_gain(4, hwk_model_be_pkg::GainC1, carrier_k1, 13);
    write_gain(4, hwk_model_be_pkg::GainC2, carrier_k2, 20);
    write_gain(4, hwk_model_be_pkg::GainF2, fll, 14);
    expect_write(RegLockPllCount, (32'(be_cfg.pll_off) << 8) | 32'(pll_on), RespOkay,
                 "LOCK_PLL_COUNT");
    be_cfg.pll_on = pll_on;
    l2_coef_set = 2;
  endtask

  // stage an L2 channel on the truth of sat_l2 with the given errors, and with the given carrier
  // phase against the truth when phase_cycles is not negative
  task automatic start_l2(int unsigned chan, longint start, chan_mode_e mode, bit aided,
                          real carrier_error_hz, real code_error_chips,
                          real phase_cycles = -1.0);
    /*verilator no_inline_task*/
    real position;
    real doppler;
    l2_cfg = new_cm(chan, start, 0.0);
    l2_cfg.mode = mode;
    l2_cfg.prn = sat_l2.prn;
    l2_cfg.cm_reset = 32'(sat_l2.cm_reset);
    l2_cfg.cl_reset = 32'(sat_l2.cl_reset);
    l2_cfg.early_spacing = 512;
    l2_cfg.very_early_spacing = 1024;
    void'($value$plusargs("l2_early=%d", l2_cfg.early_spacing));
    void'($value$plusargs("l2_very_early=%d", l2_cfg.very_early_spacing));
    l2_cfg.hold = 1'b0;
    l2_cfg.coef_set = l2_coef_set;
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
    if (phase_cycles >= 0.0) begin
      real replica;
      replica = true_carrier_l2(256 * start) - phase_cycles;
      replica -= 4294967296.0 * $floor(replica / 4294967296.0);
      l2_cfg.carr_int = int'(longint'($floor(replica)));
      l2_cfg.carr_frac = int'(longint'((replica - $floor(replica)) * 4294967296.0));
    end
    l2_cfg.set_code_state();
    $display("start %s, aided %0d, carrier error %0.2f Hz, code error %0.3f chip",
             l2_cfg.describe(), aided, carrier_error_hz, code_error_chips);
    start_channel(l2_cfg);
  endtask

  // aided L2 rates against the L1 rate in force at every pair of epoch latches
  function automatic void check_aiding(int l1_chan);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
                            chan_mode_e l2_mode = ModeCm, bit pull_in = 1'b0);
    longint lock_block;
    longint round;
    sat = new_sat(cn0);
    sat_l2 = new_l2_sat(sat);
    gen.add(sat);
    gen.add(sat_l2);
    reset_all();
    program_loops(2, 4, 255, 1, 20);
    program_l2_loops();
    if (pull_in) program_l2_pull_in();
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
    /*verilator no_inline_task*/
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

  // total carrier rate of a channel over one block, from consecutive write-backs
  function automatic real block_rate_hz(int chan, longint block);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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

  function automatic real true_carrier_l2(longint sample);
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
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
    /*verilator no_inline_task*/
    real code;
    real carrier;
    real seconds;
    seconds = real'(latch.sample) / SampleRateHz;
    code = (l2 ? replica_code_l2(latch.nco) : replica_code(latch.nco)) - ChipRateHz * seconds;
    carrier = replica_carrier(latch.nco) - (l2 ? IfL2Hz : IfL1Hz) * seconds;
    return code - carrier / (l2 ? L2CyclesPerChip : L1CyclesPerChip);
  endfunction

  function automatic real injected_total(longint first, longint last);
    /*verilator no_inline_task*/
    return 2.0 * (sat_l2.iono_rate_chips_s - sat.iono_rate_chips_s)
        * real'(last - first) / SampleRateHz;
  endfunction
