package hwk_model_be_pkg;

  import hwk_pkg::*;
  import hwk_model_pkg::*;

  localparam longint Mask48 = 64'h0000_ffff_ffff_ffff;
  localparam longint KaidL1 = 2788940;
  localparam longint KaidL2 = 3579139;
  localparam longint CodeRateLow = 64'sd134217728;
  localparam longint CodeRateHigh = 64'sd536870912;

  function automatic longint sext(longint value, int width);
    longint shifted;
    shifted = value <<< (64 - width);
    return shifted >>> (64 - width);
  endfunction

  function automatic longint sat(longint value, int width);
    longint high;
    longint low;
    high = (64'sd1 <<< (width - 1)) - 1;
    low  = -(64'sd1 <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint abs64(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // index of the highest set bit, -1 for zero
  function automatic int msb(longint unsigned value);
    for (int k = 63; k >= 0; k--) if (value[k]) return k;
    return -1;
  endfunction

  function automatic longint unsigned isqrt(longint unsigned value);
    longint unsigned root;
    longint unsigned trial;
    root = 0;
    for (int k = 31; k >= 0; k--) begin
      trial = root | (64'd1 << k);
      if (trial * trial <= value) root = trial;
    end
    return root;
  endfunction

  // vectoring cordic, angle in 2^-16 cycle and magnitude with gain and the factor 4
  function automatic void cordic(longint x_in, longint y_in, output int angle,
                                 output longint magnitude);
    int angle_table[16] = '{
        2097152,
        1238021,
        654136,
        332050,
        166669,
        83416,
        41718,
        20860,
        10430,
        5215,
        2608,
        1304,
        652,
        326,
        163,
        81
    };
    longint x;
    longint y;
    longint z;
    longint x_next;
    longint y_next;
    x_in = sext(x_in, 33);
    y_in = sext(y_in, 33);
    if (x_in < 0) begin
      x = -4 * x_in;
      y = -4 * y_in;
      z = 64'sd8388608;
    end else begin
      x = 4 * x_in;
      y = 4 * y_in;
      z = 0;
    end
    x = sext(x, 38);
    y = sext(y, 38);
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + angle_table[i];
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - angle_table[i];
      end
      x = sext(x_next, 38);
      y = sext(y_next, 38);
      z = z & 64'hff_ffff;
    end
    angle = int'(sext((z + 128) >>> 8, 16));
    magnitude = x;
  endfunction

  // shift-subtract divider of the code discriminator
  function automatic int code_ratio(longint early, longint late);
    longint n;
    longint d;
    longint remainder;
    int q;
    n = early - late;
    d = early + late;
    if (d == 0) return 0;
    remainder = abs64(n);
    q = 0;
    for (int k = 0; k < 16; k++) begin
      if (remainder >= d) begin
        q = q | (1 << (15 - k));
        remainder = remainder - d;
      end
      remainder = remainder * 2;
    end
    if (q > 32767) q = 32767;
    return (n >= 0) ? q : -q;
  endfunction

  function automatic int log2_table(int t);
    return $rtoi($floor(1024.0 * $ln(1.0 + (2.0 * t + 1.0) / 128.0) / $ln(2.0) + 0.5));
  endfunction

  function automatic longint log2_fixed(longint unsigned value);
    int j;
    int t;
    if (value == 0) return 0;
    j = msb(value);
    t = int'(((value * 64) >> j) % 64);
    return 1024 * longint'(j) + log2_table(t);
  endfunction

  class hwk_be_config;
    // gain c in [15:0], shift in [20:16], per set k and gain C1 C2 C3 F2 F3 D1 D2
    bit         [31:0] coef          [8][7];
    carr_rate_t        l1_if_rate;
    carr_rate_t        l2_if_rate;
    int                iq_shift              = 8;
    int                iq_extra_l2           = 0;
    int                iq_extra_bit          = 0;
    int                pli_fraction          = 'hcd;
    int                pli_shift             = 3;
    int                pll_on                = 'h32;
    int                pll_off               = 'h0a;
    int                cn0_window            = 8;
    int                code_on               = 'h1e00;
    int                code_off              = 'h1b00;
    int                code_count            = 1;
    int                slip_threshold        = 'h2000;
    int                bs_min                = 40;
    int                bs_margin             = 8;
    int                bs_int_len            = 20;
    bit                ho_enable             = 0;
    longint unsigned   ho_enable_from        = 0;
    int                ho_periods            = 4;
    int                ho_power_shift        = 1;
    int                ho_runner_shift       = 2;
    bit         [26:0] jump_row              [LfsrW];
  endclass

  typedef enum int {
    GainC1 = 0,
    GainC2 = 1,
    GainC3 = 2,
    GainF2 = 3,
    GainF3 = 4,
    GainD1 = 5,
    GainD2 = 6
  } gain_e;

  // lock unit state of one channel
  class hwk_lock_chan;
    bit              has_prev;
    longint          prev_i;
    longint          prev_q;
    int              prev_period;
    int              prev_phase_err;
    chan_mode_e      prev_mode;
    bit              prev_was_pll;
    longint          df;
    longint          pf;
    int              run;
    int              loss;
    lock_state_e     state;
    bit              code_lock;
    int              low_count;
    int              cn0;
    bit              cn0_new;
    int              cn0_next;
    longint unsigned s2;
    longint unsigned s4;
    longint unsigned span;
    int              count;
    bit              has_sample;
    longint unsigned prev_sample;
    int              histogram      [20];
    int              total;
    bit              bit_sync;

    function void clear();
      has_prev = 0;
      prev_i = 0;
      prev_q = 0;
      prev_period = 0;
      prev_phase_err = 0;
      prev_mode = ModeOff;
      prev_was_pll = 0;
      df = 0;
      pf = 0;
      run = 0;
      loss = 0;
      state = LockNone;
      code_lock = 0;
      low_count = 0;
      cn0 = 0;
      cn0_new = 0;
      cn0_next = 0;
      s2 = 0;
      s4 = 0;
      span = 0;
      count = 0;
      has_sample = 0;
      prev_sample = 0;
      foreach (histogram[k]) histogram[k] = 0;
      total = 0;
      bit_sync = 0;
    endfunction

    function new();
      clear();
    endfunction
  endclass

  function automatic int cn0_compute(longint unsigned s2, longint unsigned s4,
                                     longint unsigned span, int k);
    int e;
    longint unsigned m;
    longint unsigned a;
    longint unsigned b;
    longint unsigned d;
    longint unsigned r;
    longint x;
    longint value;
    e = (s2 == 0) ? 0 : ((msb(s2) - 19 > 0) ? msb(s2) - 19 : 0);
    m = s2 >> e;
    a = 2 * m * m;
    b = (s4 << k) >> (2 * e);
    if (b > 64'h3ff_ffff_ffff) b = 64'h3ff_ffff_ffff;
    d = (a > b) ? a - b : 0;
    r = isqrt(d);
    if (r == 0) return 0;
    if (r >= m) return 65535;
    x = log2_fixed(r) - log2_fixed(m - r) - log2_fixed(span) + 1024 * k;
    value = (49321 * x + 1210307627 + 32768) >>> 16;
    if (value < 0) return 0;
    if (value > 65535) return 65535;
    return int'(value);
  endfunction

  // prompt shift by dump length; bit_sync is the flag before the dump
  function automatic int prompt_shift(hwk_be_config cfg, chan_mode_e mode, bit bit_sync);
    if (mode inside {ModeCm, ModeClSearch, ModeClVerify, ModeCl}) begin
      return cfg.iq_shift + cfg.iq_extra_l2;
    end
    if (mode == ModeCa && bit_sync) return cfg.iq_shift + cfg.iq_extra_bit;
    return cfg.iq_shift;
  endfunction

  // one dump through the lock unit
  function automatic lock_out_t lock_step(hwk_be_config cfg, hwk_lock_chan st, lock_in_t in);
    lock_out_t out;
    int shift;
    longint scaled_i;
    longint scaled_q;
    longint power;
    longint diff;
    longint dot;
    longint unsigned p;
    longint unsigned sample;
    lock_state_e state_before;
    bit pl;
    bit slip;
    bit counting;
    int step;
    int best;
    int best_index;
    int second;

    out = '0;
    out.chan = in.chan;

    // code lock from a finished window
    if (st.cn0_new) begin
      st.cn0 = st.cn0_next;
      st.cn0_new = 0;
      if (st.cn0 < cfg.code_off) st.low_count = (st.low_count < 15) ? st.low_count + 1 : 15;
      else st.low_count = 0;
      if (st.cn0 >= cfg.code_on) st.code_lock = 1;
      else if (st.low_count >= cfg.code_count) st.code_lock = 0;
    end
    out.cn0 = Cn0W'(st.cn0);

    // prompt products
    shift = prompt_shift(cfg, in.mode, st.bit_sync);
    scaled_i = sat(longint'(in.prompt.i) >>> shift, 16);
    scaled_q = sat(longint'(in.prompt.q) >>> shift, 16);
    power = scaled_i * scaled_i + scaled_q * scaled_q;
    diff = scaled_i * scaled_i - scaled_q * scaled_q;
    dot = scaled_i * st.prev_i + scaled_q * st.prev_q;

    // phase lock indicator
    st.df = st.df + ((diff - st.df) >>> cfg.pli_shift);
    st.pf = st.pf + ((power - st.pf) >>> cfg.pli_shift);
    pl = (256 * st.df) > (longint'(cfg.pli_fraction) * st.pf);

    // lock state
    state_before = st.state;
    st.run = pl ? ((st.run < 255) ? st.run + 1 : 255) : 0;
    st.loss = pl ? 0 : ((st.loss < 255) ? st.loss + 1 : 255);
    if (!st.code_lock) st.state = LockNone;
    else if (state_before == LockNone) st.state = LockFll;
    else if (state_before == LockFll) st.state = (st.run >= cfg.pll_on) ? LockPll : LockFll;
    else st.state = (st.loss >= cfg.pll_off) ? LockFll : LockPll;

    // slip events
    slip = 0;
    step = int'(sext(longint'(in.phase_err) - st.prev_phase_err, 16));
    if (step < 0) step = -step;
    if (state_before == LockPll && st.prev_was_pll && step > cfg.slip_threshold) slip = 1;
    if (state_before == LockPll && st.state != LockPll) slip = 1;
    if (st.has_prev && st.prev_mode != ModeCl && in.mode == ModeCl && in.prompt.i < 0) slip = 1;

    // moment window
    sample = (longint'(in.block) * 256 + in.offset) & 64'hffff_ffff;
    if (!st.has_sample) begin
      st.has_sample  = 1;
      st.prev_sample = sample;
    end else begin
      p = longint'(power) >> 10;
      st.s2 = (st.s2 + p) & 64'hffff_ffff;
      st.s4 = (st.s4 + p * p) & 64'h1f_ffff_ffff_ffff;
      st.span = (st.span + sample - st.prev_sample) & 64'hffff_ffff;
      st.count++;
      st.prev_sample = sample;
      if (st.count >= (1 << cfg.cn0_window)) begin
        st.cn0_next = cn0_compute(st.s2, st.s4, st.span, cfg.cn0_window);
        st.cn0_new = 1;
        st.s2 = 0;
        st.s4 = 0;
        st.span = 0;
        st.count = 0;
      end
    end

    // bit synchronization
    counting = in.mode == ModeCa && !st.bit_sync && st.code_lock && st.has_prev &&
        st.prev_period < 20 && in.period == period_count_t'((st.prev_period + 1) % 20);
    if (counting) begin
      if (dot < 0) begin
        if (st.histogram[st.prev_period] < 255) st.histogram[st.prev_period]++;
        if (st.total < 65535) st.total++;
      end
      best = -1;
      best_index = 0;
      foreach (st.histogram[k]) begin
        if (st.histogram[k] > best) begin
          best = st.histogram[k];
          best_index = k;
        end
      end
      second = 0;
      foreach (st.histogram[k])
      if (k != best_index && st.histogram[k] > second) second = st.histogram[k];
      if (st.total >= cfg.bs_min && best - second >= cfg.bs_margin) begin
        out.align_valid = 1;
        out.period_adj = period_count_t'((20 - best_index) % 20);
        out.int_len = int_len_t'(cfg.bs_int_len);
        st.bit_sync = 1;
        st.s2 = 0;
        st.s4 = 0;
        st.span = 0;
        st.count = 0;
        st.has_sample = 0;
      end
    end

    // previous values
    st.prev_i = scaled_i;
    st.prev_q = scaled_q;
    st.prev_period = in.period;
    st.prev_phase_err = in.phase_err;
    st.prev_mode = in.mode;
    st.prev_was_pll = (state_before == LockPll);
    st.has_prev = 1;

    out.flags.phase_lock = pl;
    out.flags.code_lock = st.code_lock;
    out.flags.bit_sync = st.bit_sync;
    out.flags.slip = slip;
    out.flags.state = st.state;
    return out;
  endfunction

  // cl handover sequencer

  typedef enum int {
    HoIdle     = 0,
    HoSearch   = 1,
    HoVerify   = 2,
    HoTakeover = 3,
    HoTrack    = 4,
    HoFailed   = 5
  } ho_state_e;

  localparam int HoSearchDumps = 20;

  typedef struct {
    longint unsigned block;
    chan_mode_e      mode;
  } mode_change_t;

  // what the sequencer writes with one dump's update
  typedef struct {
    bit         mode_valid;
    chan_mode_e mode;
    bit         load_valid;
    cl_load_t   load;
    bit         take;
    bit         step_valid;
    bit [31:0]  carr_step;
    int         period_adj;
    bit         first_cl;
  } ho_write_t;

  class hwk_ho_chan;
    bit              eligible;
    ho_state_e       state;
    bit              pass;
    int              index;
    int              passed;
    longint unsigned best;
    longint unsigned runner;
    int              hyp;
    bit              cl_done;
    bit       [26:0] cl_reset;
    bit       [26:0] states      [CmPeriodsPerCl];
    mode_change_t    modes       [$];

    function void clear(bit eligible_in, bit [26:0] cl_reset_in);
      eligible = eligible_in;
      state = HoIdle;
      pass = 0;
      index = 0;
      passed = 0;
      best = 0;
      runner = 0;
      hyp = 0;
      cl_done = 0;
      cl_reset = cl_reset_in;
    endfunction

    function ho_report_t report();
      ho_report_t value;
      value.state = 3'(state);
      value.pass = pass;
      value.hyp = 7'(hyp);
      return value;
    endfunction

    function chan_mode_e mode_at(longint unsigned block);
      chan_mode_e value;
      value = ModeOff;
      foreach (modes[k]) if (modes[k].block <= block) value = modes[k].mode;
      return value;
    endfunction
  endclass

  function automatic bit [26:0] jump(hwk_be_config cfg, bit [26:0] state);
    bit [26:0] result;
    for (int r = 0; r < LfsrW; r++) result[r] = ^(cfg.jump_row[r] & state);
    return result;
  endfunction

  // S_j for j = 0 to 74, one matrix product per step and none across 74
  function automatic void ho_states(hwk_be_config cfg, hwk_ho_chan ho);
    ho.states[0] = ho.cl_reset;
    for (int j = 1; j < CmPeriodsPerCl; j++) ho.states[j] = jump(cfg, ho.states[j-1]);
  endfunction

  // arm sums of an l2 dump, scaled as its prompt
  function automatic longint unsigned ho_power(hwk_be_config cfg, iq_t sum);
    longint i;
    longint q;
    i = sat(longint'(sum.i) >>> (cfg.iq_shift + cfg.iq_extra_l2), 16);
    q = sat(longint'(sum.q) >>> (cfg.iq_shift + cfg.iq_extra_l2), 16);
    return longint'(i * i + q * q);
  endfunction

  // search period n tests h = 4n + a on arm a
  function automatic cl_load_t search_load(hwk_ho_chan ho, int n, int e);
    cl_load_t load;
    load = '0;
    load.period = period_count_t'(e);
    for (int a = 0; a < NumSearchArms; a++) begin
      if (4 * n + a < CmPeriodsPerCl) begin
        load.valid[a] = 1'b1;
        load.state[a] = ho.states[(5*n+a)%CmPeriodsPerCl];
      end
    end
    return load;
  endfunction

  function automatic cl_load_t verify_load(hwk_ho_chan ho, int index, int e);
    cl_load_t load;
    load = '0;
    load.period = period_count_t'(e);
    load.valid[0] = 1'b1;
    load.state[0] = ho.states[(ho.hyp+index+1)%CmPeriodsPerCl];
    return load;
  endfunction

  function automatic void ho_start(hwk_be_config cfg, hwk_ho_chan ho, bit pass, int e,
                                   ref ho_write_t write);
    ho_states(cfg, ho);
    ho.state = HoSearch;
    ho.pass = pass;
    ho.index = 0;
    ho.passed = 0;
    ho.best = 0;
    ho.runner = 0;
    ho.hyp = 0;
    write.mode_valid = 1;
    write.mode = ModeClSearch;
    write.load_valid = 1;
    write.load = search_load(ho, 0, e);
  endfunction

  function automatic void ho_back_to_cm(ref ho_write_t write);
    write.mode_valid = 1;
    write.mode = ModeCm;
    write.load_valid = 1;
    write.load = '0;
  endfunction

  // one dump of an L2 channel; the writes join the dump's own update
  function automatic ho_write_t ho_step(hwk_be_config cfg, hwk_ho_chan ho, chan_mode_e mode,
                                        model_entry_t entry, lock_out_t lock_out, iq_t prompt);
    ho_write_t write;
    bit locked;
    int e;
    int t;
    int h;
    longint unsigned metric;
    longint unsigned power;
    arm_e arms[NumSearchArms] = '{ArmVeryEarly, ArmEarly, ArmLate, ArmVeryLate};

    write = '{mode: ModeOff, load: '0, carr_step: '0, default: 0};
    if (!ho.eligible) return write;
    e = (int'(entry.code_period) + 1) % CmPeriodsPerCl;
    locked = lock_out.flags.code_lock && lock_out.flags.state == LockPll;

    // loss of lock ends a pass
    if ((ho.state == HoSearch || ho.state == HoVerify) && !locked) begin
      ho_back_to_cm(write);
      ho.state = HoIdle;
      return write;
    end

    case (ho.state)
      HoIdle: begin
        if (cfg.ho_enable && entry.sample >= cfg.ho_enable_from && mode == ModeCm && locked)
          ho_start(cfg, ho, ho.pass, e, write);
      end

      HoSearch: begin
        if (ho.index >= 1) begin
          for (int a = 0; a < NumSearchArms; a++) begin
            h = 4 * (ho.index - 1) + a;
            if (h >= CmPeriodsPerCl) continue;
            metric = ho_power(cfg, entry.acc[arms[a]][SlotCl]);
            if (metric > ho.best) begin
              ho.runner = ho.best;
              ho.best = metric;
              ho.hyp = h;
            end else if (metric > ho.runner) begin
              ho.runner = metric;
            end
          end
        end
        write.load_valid = 1;
        if (ho.index < HoSearchDumps - 2) begin
          write.load = search_load(ho, ho.index + 1, e);
        end else if (ho.index == HoSearchDumps - 2) begin
          write.load = '0;
          write.load.period = period_count_t'(e);
        end else begin
          write.mode_valid = 1;
          write.mode = ModeClVerify;
          write.load = verify_load(ho, ho.index, e);
          ho.state = HoVerify;
        end
        ho.index++;
      end

      HoVerify: begin
        if (ho.index > HoSearchDumps) begin
          metric = ho_power(cfg, entry.acc[ArmVeryEarly][SlotCl]);
          power = ho_power(cfg, prompt);
          if (metric < (power >> cfg.ho_power_shift)
              || metric < ((ho.runner << cfg.ho_runner_shift) & Mask48)) begin
            if (ho.pass == 0) ho_start(cfg, ho, 1'b1, e, write);
            else begin
              ho_back_to_cm(write);
              ho.state = HoFailed;
            end
            return write;
          end
          ho.passed++;
          if (ho.passed == cfg.ho_periods) begin
            t = (ho.hyp + HoSearchDumps + 1 + cfg.ho_periods) % CmPeriodsPerCl;
            write.step_valid = 1;
            write.carr_step = 0;
            write.period_adj = (t - e + CmPeriodsPerCl) % CmPeriodsPerCl;
            write.take = 1;
            write.load_valid = 1;
            write.load = '0;
            write.load.period = period_count_t'(t);
            write.load.state[0] = ho.states[t];
            ho.state = HoTakeover;
            return write;
          end
        end
        write.load_valid = 1;
        write.load = verify_load(ho, ho.index, e);
        ho.index++;
      end

      HoTakeover: begin
        write.mode_valid = 1;
        write.mode = ModeCl;
        ho.state = HoTrack;
      end

      HoTrack: begin
        if (!ho.cl_done) begin
          ho.cl_done = 1;
          write.first_cl = 1;
          write.load_valid = 1;
          write.load = '0;
          if (prompt.i < 0) begin
            write.step_valid = 1;
            write.carr_step = 32'h8000_0000;
            write.period_adj = 0;
          end
        end
      end

      default: ;
    endcase
    return write;
  endfunction

  // back-end state of one channel
  class hwk_be_chan;
    generation_t  gen;
    bit           installed;
    chan_mode_e   mode;
    bit           hold;
    int           coef_set;
    int           dump_ms;
    longint       accel;
    longint       freq;
    longint       code_int;
    bit           has_prompt;
    iq_t          prompt;
    bit           sticky_slip;
    lock_flags_t  flags;
    int           cn0;
    bit           aid_want;
    bit           aid_on;
    hwk_lock_chan lock;
    hwk_ho_chan   ho;

    function new();
      lock = new;
      ho = new;
    endfunction
  endclass

  // what one dump did, for checks at unit or top level
  typedef struct {
    int              chan;
    longint unsigned effective_block;
    int              phase_err;
    int              code_err;
    int              freq_err;
    lock_in_t        lock_in;
    lock_out_t       lock_out;
    bit              wrote;
    nco_rates_t      rates;
    bit              aid_wrote;
    nco_rates_t      aid_rates;
  } dump_info_t;

  // usage
  //   be = new(cfg); be.attach(chan, chan_model) for all 40 channels
  //   be.install(chan, channel_config) in place of chan_model.install, for every commit
  //   be.process(entry, info, fields, fields_valid) for each entry in queue order, straight
  //   after the visit that made it; updates go into the attached channel models
  class hwk_be_model;
    hwk_be_config  cfg;
    hwk_chan_model chans[NumChannels];
    hwk_be_chan    state[NumChannels];

    function new(hwk_be_config config_in);
      cfg = config_in;
      foreach (state[c]) state[c] = new;
    endfunction

    function void attach(int unsigned chan, hwk_chan_model model);
      chans[chan] = model;
    endfunction

    function longint gain(int set, gain_e which, longint x);
      longint c;
      int shift;
      c = sext(cfg.coef[set][which] & 32'hffff, 16);
      shift = int'((cfg.coef[set][which] >> 16) & 32'h1f);
      return ((c * x) <<< 16) >>> shift;
    endfunction

    function carr_rate_t if_rate(int unsigned chan);
      return (chan < NumL1Channels) ? cfg.l1_if_rate : cfg.l2_if_rate;
    endfunction

    function longint aiding_term(int unsigned chan, carr_rate_t rate, nco_rates_t newest);
      longint doppler;
      doppler = longint'(rate) - longint'(if_rate(chan));
      if (chan >= NumL1Channels && newest.aid_en) doppler = doppler + longint'(newest.aid_q);
      return (doppler * ((chan < NumL1Channels) ? KaidL1 : KaidL2)) >>> 32;
    endfunction

    function longint fold(nco_rates_t rates);
      return (longint'(rates.aid_q) <<< 16) + (65536 * longint'(rates.aid_r)) / 77;
    endfunction

    function void write(int unsigned chan, longint unsigned effective, nco_rates_t rates);
      chans[chan].apply_update(effective, rates);
    endfunction

    function void ho_apply(int unsigned chan, longint unsigned effective, ho_write_t ho_write);
      hwk_be_chan st;
      st = state[chan];
      if (ho_write.mode_valid) begin
        st.mode = ho_write.mode;
        st.ho.modes.push_back('{block: effective, mode: ho_write.mode});
        chans[chan].set_mode(ho_write.mode);
      end
      if (ho_write.load_valid) begin
        chans[chan].set_cl_load(ho_write.load);
        chans[chan].set_cl_take(ho_write.take);
      end
      if (ho_write.step_valid) begin
        chans[chan].apply_step(effective, ho_write.carr_step, ho_write.period_adj);
      end
    endfunction

    // mode in force at a block, as the control context holds it
    function chan_mode_e mode_at(int unsigned chan, longint unsigned block);
      return state[chan].ho.mode_at(block);
    endfunction

    // install and the aiding settlement of the pair
    function void install(int unsigned chan, hwk_chan_config config_in);
      hwk_be_chan st;
      hwk_be_chan partner;
      nco_rates_t rates;
      nco_rates_t partner_rates;
      longint g0;
      int unsigned other;
      longint unsigned start;

      chans[chan].install(config_in);
      st = state[chan];
      start = config_in.start_block;
      rates = config_in.rates;
      st.gen = config_in.gen;
      st.installed = (config_in.mode != ModeOff);
      st.mode = config_in.mode;
      st.hold = config_in.hold;
      st.coef_set = config_in.coef_set;
      st.dump_ms = (chan < NumL1Channels) ? int'(rates.int_len) : 20;
      st.has_prompt = 0;
      st.prompt = '0;
      st.sticky_slip = 0;
      st.flags = '0;
      st.cn0 = 0;
      st.lock.clear();
      st.ho.clear(chan >= NumL1Channels && config_in.mode == ModeCm && !config_in.hold,
                  config_in.cl_reset);
      st.ho.modes.delete();
      st.ho.modes.push_back('{block: start, mode: config_in.mode});
      st.accel = 0;
      st.freq  = sext(longint'(rates.carr_rate) - longint'(if_rate(chan)), 32) <<< 16;

      if (chan >= NumL1Channels) begin
        other = chan - NumL1Channels;
        st.aid_want = rates.aid_en && config_in.mode != ModeOff;
        st.aid_on = 0;
        if (st.aid_want) begin
          if (chans[other].active && chans[other].mode == ModeCa) begin
            st.aid_on = 1;
            aid_terms(chans[other].newest_rates().carr_rate, cfg.l1_if_rate, rates.aid_q,
                      rates.aid_r);
            rates.aid_en = 1;
          end else begin
            rates.aid_en = 0;
          end
          write(chan, start, rates);
        end
      end
      g0 = aiding_term(chan, config_in.rates.carr_rate, rates);
      st.code_int = sext(longint'(config_in.rates.code_rate) - 64'sd268435456 - g0, 32) <<< 16;

      if (chan < NumL1Channels) begin
        other   = chan + NumL1Channels;
        partner = state[other];
        if (partner.installed && partner.aid_want) begin
          partner_rates = chans[other].newest_rates();
          if (config_in.mode == ModeCa) begin
            if (!partner.aid_on) begin
              partner.aid_on = 1;
              aid_terms(rates.carr_rate, cfg.l1_if_rate, partner_rates.aid_q, partner_rates.aid_r);
              partner.freq = sext(partner.freq - fold(partner_rates), 48);
              partner_rates.carr_rate = partner_rates.carr_rate - partner_rates.aid_q;
              partner_rates.aid_en = 1;
            end else begin
              aid_terms(rates.carr_rate, cfg.l1_if_rate, partner_rates.aid_q, partner_rates.aid_r);
            end
            write(other, start, partner_rates);
          end else if (partner.aid_on) begin
            partner.aid_on = 0;
            partner.freq = sext(partner.freq + fold(partner_rates), 48);
            partner_rates.carr_rate = partner_rates.carr_rate + partner_rates.aid_q;
            partner_rates.aid_en = 0;
            write(other, start, partner_rates);
          end
        end
      end
    endfunction

    // one queue entry
    function void process(model_entry_t entry, output dump_info_t info,
                          output epoch_fields_t fields, output bit fields_valid);
      hwk_be_chan st;
      iq_t prompt;
      iq_t early;
      iq_t late;
      int slot;
      int phase_err;
      int code_err;
      int freq_err;
      int angle;
      int set;
      int ms;
      longint magnitude_early;
      longint magnitude_late;
      longint magnitude;
      longint unsigned largest;
      int shift;
      longint a;
      longint b;
      longint u;
      longint v;
      longint dot;
      longint cross_product;
      longint code_in;
      longint code_sum;
      longint term_c3;
      longint term_f3;
      longint unsigned effective;
      nco_rates_t rates;
      nco_rates_t partner_rates;
      lock_in_t lock_in;
      lock_out_t lock_out;
      int unsigned other;
      ho_write_t ho_write;

      info.chan = entry.chan;
      info.wrote = 0;
      info.aid_wrote = 0;
      fields = '0;
      fields_valid = 0;
      if (entry.kind == EntryMarker) return;
      st = state[entry.chan];
      if (!st.installed || entry.gen != st.gen) return;

      if (entry.kind == EntryEpoch) begin
        fields.chan = channel_t'(entry.chan);
        fields.gen = entry.gen;
        fields.mode = st.mode;
        fields.prompt = st.has_prompt ? st.prompt : '0;
        fields.lock = st.flags;
        fields.lock.slip = st.sticky_slip;
        fields.cn0 = Cn0W'(st.cn0);
        fields.handover = st.ho.report();
        fields_valid = 1;
        st.sticky_slip = 0;
        return;
      end

      // discriminators
      slot   = (st.mode == ModeCl) ? SlotCl : SlotCm;
      prompt = entry.acc[ArmPrompt][slot];
      early  = entry.acc[ArmEarly][slot];
      late   = entry.acc[ArmLate][slot];
      if (st.mode == ModeCl) begin
        cordic(prompt.i, prompt.q, phase_err, magnitude);
      end else begin
        cordic(abs64(prompt.i), (prompt.i >= 0) ? longint'(prompt.q) : -longint'(prompt.q),
               phase_err, magnitude);
      end
      cordic(early.i, early.q, angle, magnitude_early);
      cordic(late.i, late.q, angle, magnitude_late);
      code_err = code_ratio(magnitude_early, magnitude_late);
      freq_err = 0;
      if (st.has_prompt) begin
        largest = abs64(st.prompt.i);
        if (abs64(st.prompt.q) > largest) largest = abs64(st.prompt.q);
        if (abs64(prompt.i) > largest) largest = abs64(prompt.i);
        if (abs64(prompt.q) > largest) largest = abs64(prompt.q);
        shift = msb(largest) + 1 - 15;
        if (shift < 0) shift = 0;
        a = longint'(st.prompt.i) >>> shift;
        b = longint'(st.prompt.q) >>> shift;
        u = longint'(prompt.i) >>> shift;
        v = longint'(prompt.q) >>> shift;
        dot = a * u + b * v;
        cross_product = a * v - b * u;
        if (st.mode == ModeCl) cordic(dot, cross_product, freq_err, magnitude);
        else cordic(abs64(dot), (dot >= 0) ? cross_product : -cross_product, freq_err, magnitude);
      end

      // lock unit
      lock_in.chan = channel_t'(entry.chan);
      lock_in.mode = st.mode;
      lock_in.block = block_t'(entry.sample >> 8);
      lock_in.offset = offset_t'(entry.sample);
      lock_in.period = period_count_t'(entry.code_period);
      lock_in.prompt = prompt;
      lock_in.phase_err = disc_t'(phase_err);
      lock_in.code_err = disc_t'(code_err);
      lock_out = lock_step(cfg, st.lock, lock_in);
      ms = st.dump_ms;
      st.has_prompt = 1;
      st.prompt = prompt;
      st.flags = lock_out.flags;
      st.cn0 = lock_out.cn0;
      if (lock_out.flags.slip) st.sticky_slip = 1;

      effective = (entry.sample >> 8) + 1;
      info.chan = entry.chan;
      info.effective_block = effective;
      info.phase_err = phase_err;
      info.code_err = code_err;
      info.freq_err = freq_err;
      info.lock_in = lock_in;
      info.lock_out = lock_out;
      if (st.hold) return;

      // cl handover, before the loops because the first CL dump changes their inputs
      ho_write = ho_step(cfg, st.ho, st.mode, entry, lock_out, prompt);
      if (ho_write.first_cl) freq_err = 0;
      if (ho_write.step_valid && ho_write.carr_step != 0) phase_err = int'(sext(phase_err + 32768, 16));

      // loop filters
      set = 2 * st.coef_set + ((lock_out.flags.state == LockPll) ? 1 : 0);
      term_c3 = sat(gain(set, GainC3, ms * phase_err), 32);
      term_f3 = sat(gain(set, GainF3, freq_err), 32);
      st.accel = sat(st.accel + term_c3 + term_f3, 32);
      st.freq = sext(
          st.freq + gain(
              set, GainC2, ms * phase_err
          ) + gain(
              set, GainF2, freq_err
          ) + ms * st.accel,
          48
      );
      rates = chans[entry.chan].newest_rates();
      rates.carr_rate = carr_rate_t'(sext(((st.freq + gain(set, GainC1, phase_err)) & Mask48) >> 16,
                                          32)) + if_rate(entry.chan);
      code_in = (st.mode == ModeClSearch || st.mode == ModeClVerify) ? 0 : code_err;
      st.code_int = sext(st.code_int + gain(set, GainD2, ms * code_in), 48);
      code_sum = 64'sd268435456 + aiding_term(entry.chan, rates.carr_rate, rates)
          + sext(((st.code_int + gain(set, GainD1, code_in)) & Mask48) >> 16, 32);
      if (code_sum > CodeRateHigh) code_sum = CodeRateHigh;
      if (code_sum < CodeRateLow) code_sum = CodeRateLow;
      rates.code_rate = code_rate_t'(code_sum);
      if (lock_out.align_valid) begin
        rates.int_len = lock_out.int_len;
        st.dump_ms = int'(lock_out.int_len);
        chans[entry.chan].apply_step(effective, 32'd0, lock_out.period_adj);
      end
      write(entry.chan, effective, rates);
      info.wrote = 1;
      info.rates = rates;
      ho_apply(entry.chan, effective, ho_write);

      // aiding of the L2 partner
      if (entry.chan < NumL1Channels) begin
        other = entry.chan + NumL1Channels;
        if (state[other].installed) begin
          partner_rates = chans[other].newest_rates();
          if (partner_rates.aid_en) begin
            aid_terms(rates.carr_rate, cfg.l1_if_rate, partner_rates.aid_q, partner_rates.aid_r);
            write(other, effective, partner_rates);
            info.aid_wrote = 1;
            info.aid_rates = partner_rates;
          end
        end
      end
    endfunction
  endclass

  typedef logic [63:0] record_words_t[8];

  // measurement record of one channel from its epoch latch and epoch fields
  function automatic void build_record(latch_t latch, epoch_fields_t fields, chan_mode_e mode,
                                       bit visited, bit overrun, bit sample_loss,
                                       logic [31:0] epoch_number, output record_words_t words);
    foreach (words[k]) words[k] = '0;
    words[0] = latch.sample;
    if (visited) begin
      words[1] = {latch.nco.carr_int, latch.nco.carr_frac};
      words[2][31:0] = latch.nco.code_frac;
      words[2][46:32] = latch.nco.code_chip;
      words[2][54:48] = latch.nco.code_period;
      words[2][62:56] = latch.nco.aid_rem;
      words[3] = {latch.rates.code_rate, latch.rates.carr_rate};
      words[4] = {fields.prompt.q, fields.prompt.i};
      words[5][31:0] = latch.rates.aid_q;
      words[5][38:32] = latch.rates.aid_r;
      words[5][39] = latch.rates.aid_en;
      words[5][44:40] = latch.rates.int_len;
      words[5][63:48] = fields.cn0;
      words[6][25] = fields.lock.phase_lock;
      words[6][26] = fields.lock.code_lock;
      words[6][27] = fields.lock.bit_sync;
      words[6][28] = fields.lock.slip;
      words[6][33:32] = fields.lock.state;
      words[6][38:36] = fields.handover.state;
      words[6][39] = fields.handover.pass;
      words[6][46:40] = fields.handover.hyp;
    end
    words[6][5:0] = latch.chan;
    words[6][10:8] = visited ? fields.mode : mode;
    words[6][23:16] = latch.gen;
    words[6][24] = visited;
    words[6][29] = overrun;
    words[6][30] = sample_loss;
    words[7][31:0] = epoch_number;
  endfunction

  function automatic int unsigned model_be_self_check();
    int unsigned errors;
    int expected_log2[64] = '{
        11,
        34,
        57,
        79,
        100,
        122,
        143,
        164,
        184,
        204,
        224,
        244,
        264,
        283,
        302,
        320,
        339,
        357,
        375,
        393,
        411,
        428,
        445,
        462,
        479,
        495,
        512,
        528,
        544,
        560,
        576,
        591,
        607,
        622,
        637,
        652,
        667,
        681,
        696,
        710,
        724,
        738,
        752,
        766,
        780,
        793,
        807,
        820,
        833,
        846,
        859,
        872,
        885,
        898,
        910,
        922,
        935,
        947,
        959,
        971,
        983,
        995,
        1007,
        1018
    };
    int angle;
    longint magnitude;
    real reference;
    real error;
    real radius;
    longint x;
    longint y;
    errors = 0;

    foreach (expected_log2[t]) if (log2_table(t) != expected_log2[t]) errors++;

    // cordic accuracy claims
    for (int k = 0; k < 720; k++) begin
      radius = (k % 3 == 0) ? 16384.0 : ((k % 3 == 1) ? 1.0e6 : 4.0e9);
      x = $rtoi(radius * $cos(2.0 * 3.141592653589793 * k / 720.0 + 0.01));
      y = $rtoi(radius * $sin(2.0 * 3.141592653589793 * k / 720.0 + 0.01));
      cordic(x, y, angle, magnitude);
      reference = $atan2(real'(y), real'(x)) / (2.0 * 3.141592653589793) * 65536.0;
      error = real'(angle) - reference;
      if (error > 32768.0) error = error - 65536.0;
      if (error < -32768.0) error = error + 65536.0;
      if (error > 2.0 || error < -2.0) errors++;
      reference = 4.0 * 1.6468 * $sqrt(real'(x) * real'(x) + real'(y) * real'(y));
      error = real'(magnitude) - reference;
      if (error < 0) error = -error;
      if (error > 0.001 * reference + 4.0 + 0.0001 * reference) errors++;
    end
    return errors;
  endfunction

endpackage
