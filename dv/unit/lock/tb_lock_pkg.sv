package tb_lock_pkg;

  import hwk_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam real SampleRate = 16.368e6;

  // seeded normal and uniform draws
  class lock_gauss;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) begin
        state = 1;
      end
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function real uniform();
      return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function real normal();
      real u1;
      real u2;
      u1 = uniform();
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
    endfunction
  endclass

  // register settings as the model sees them
  typedef struct {
    int iq_shift;
    int iq_extra_l2;
    int iq_extra_sync;
    int pli_frac;
    int pli_shift;
    int pll_on;
    int pll_off;
    int cn0_win;
    int code_on;
    int code_off;
    int code_count;
    int slip_thr;
    int bs_min;
    int bs_margin;
    int bs_int_len;
  } cfg_t;

  function automatic cfg_t cfg_reset();
    cfg_t cfg;
    cfg.iq_shift   = 8;
    cfg.iq_extra_l2 = 0;
    cfg.iq_extra_sync = 0;
    cfg.pli_frac   = 205;
    cfg.pli_shift  = 3;
    cfg.pll_on     = 50;
    cfg.pll_off    = 10;
    cfg.cn0_win    = 8;
    cfg.code_on    = 7680;
    cfg.code_off   = 6912;
    cfg.code_count = 1;
    cfg.slip_thr   = 'h2000;
    cfg.bs_min     = 40;
    cfg.bs_margin  = 8;
    cfg.bs_int_len = 20;
    return cfg;
  endfunction

  // one window as the model closed it, with a double-precision estimate beside it
  typedef struct {
    int  chan;
    int  cn0;
    real exact_db;
  } window_t;

  // transaction-level model written from the lock unit's specification
  class lock_model;

    typedef struct {
      int     hist[20];
      int     total;
      bit     bit_sync;
      bit     have_sample;
      longint sample_prev;
      longint sum2;
      longint sum4;
      longint span;
      int     count;
      longint diff_filt;
      longint pow_filt;
      int     state;
      int     run;
      int     loss;
      bit     started;
      int     mode_prev;
      bit     was_pll;
      int     phase_err_prev;
      longint i_prev;
      longint q_prev;
      int     period_prev;
      int     cn0;
      bit     code_lock;
      int     low_count;
      bit     fresh;
      real    m2;
      real    m4;
      real    time_sum;
    } chan_t;

    chan_t   chans    [NumChannels];
    int      table_log[         64];
    window_t windows  [          $];
    bit      verbose;

    function new();
      for (int t = 0; t < 64; t++) begin
        table_log[t] = int'($floor(1024.0 * $ln(1.0 + (2.0 * t + 1.0) / 128.0) / $ln(2.0) + 0.5));
      end
      reset();
    endfunction

    function void clear(int c);
      chan_t blank;
      for (int k = 0; k < 20; k++) begin
        blank.hist[k] = 0;
      end
      blank.total = 0;
      blank.bit_sync = 0;
      blank.have_sample = 0;
      blank.sample_prev = 0;
      blank.sum2 = 0;
      blank.sum4 = 0;
      blank.span = 0;
      blank.count = 0;
      blank.diff_filt = 0;
      blank.pow_filt = 0;
      blank.state = 0;
      blank.run = 0;
      blank.loss = 0;
      blank.started = 0;
      blank.mode_prev = 0;
      blank.was_pll = 0;
      blank.phase_err_prev = 0;
      blank.i_prev = 0;
      blank.q_prev = 0;
      blank.period_prev = 0;
      blank.cn0 = 0;
      blank.code_lock = 0;
      blank.low_count = 0;
      blank.fresh = 0;
      blank.m2 = 0.0;
      blank.m4 = 0.0;
      blank.time_sum = 0.0;
      chans[c] = blank;
    endfunction

    function void reset();
      for (int c = 0; c < NumChannels; c++) begin
        clear(c);
      end
    endfunction

    static function int msb(longint unsigned x);
      int j;
      j = 0;
      for (int k = 0; k < 64; k++) begin
        if (x[k]) begin
          j = k;
        end
      end
      return j;
    endfunction

    static function longint sat16(longint x);
      if (x > 32767) begin
        return 32767;
      end
      if (x < -32768) begin
        return -32768;
      end
      return x;
    endfunction

    function longint log2_fixed(longint x);
      int j;
      int t;
      if (x <= 0) begin
        return 0;
      end
      j = msb(x);
      t = int'(((x * 64) >> j) & 63);
      return 1024 * j + table_log[t];
    endfunction

    static function longint isqrt(longint x);
      longint r;
      r = longint'($floor($sqrt(real'(x))));
      while (r * r > x) begin
        r--;
      end
      while ((r + 1) * (r + 1) <= x) begin
        r++;
      end
      return r;
    endfunction

    function int estimate(longint s2, longint s4, longint span, int k);
      int     e;
      longint m;
      longint a;
      longint b;
      longint d;
      longint r;
      longint x;
      longint y;
      longint cap;
      e = (s2 == 0) ? 0 : msb(s2) - 19;
      if (e < 0) begin
        e = 0;
      end
      m   = s2 >> e;
      a   = 2 * m * m;
      cap = (longint'(1) << 42) - 1;
      if (2 * e >= k) begin
        b = s4 >> (2 * e - k);
      end else if (s4 > (cap >> (k - 2 * e))) begin
        b = cap;
      end else begin
        b = s4 << (k - 2 * e);
      end
      if (b > cap) begin
        b = cap;
      end
      d = (a > b) ? a - b : 0;
      r = isqrt(d);
      if (r == 0) begin
        return 0;
      end
      if (r >= m) begin
        return 65535;
      end
      x = log2_fixed(r) - log2_fixed(m - r) - log2_fixed(span) + 1024 * k;
      y = 49321 * x + 1210307627 + 32768;
      y = y >>> 16;
      if (y < 0) begin
        return 0;
      end
      if (y > 65535) begin
        return 65535;
      end
      return int'(y);
    endfunction

    function lock_out_t dump(lock_in_t item, cfg_t cfg);
      lock_out_t out;
      int        c;
      longint    i_s;
      longint    q_s;
      longint    power;
      longint    diff;
      longint    dot;
      longint    p;
      longint    sample;
      bit        pl;
      bit        step;
      int        phase_step;
      bit        eligible;
      bit        declare;
      int        best;
      int        best_value;
      int        second;
      bit        close;
      int        run;
      int        loss;
      int        next;
      bit        loss_slip;
      bit        handover;
      int        cn0_out;
      int        shift;

      c = int'(item.chan);

      // code lock from a fresh estimate
      if (chans[c].fresh) begin
        if (chans[c].cn0 < cfg.code_off) begin
          chans[c].low_count = (chans[c].low_count < 15) ? chans[c].low_count + 1 : 15;
        end else begin
          chans[c].low_count = 0;
        end
        if (chans[c].cn0 >= cfg.code_on) begin
          chans[c].code_lock = 1;
        end else if (chans[c].low_count >= cfg.code_count) begin
          chans[c].code_lock = 0;
        end
        chans[c].fresh = 0;
      end
      cn0_out = chans[c].cn0;

      // scaled prompt and products
      shift = cfg.iq_shift;
      if (item.mode inside {ModeCm, ModeClSearch, ModeClVerify, ModeCl}) begin
        shift += cfg.iq_extra_l2;
      end else if (item.mode == ModeCa && chans[c].bit_sync) begin
        shift += cfg.iq_extra_sync;
      end
      i_s = sat16(longint'(item.prompt.i) >>> shift);
      q_s = sat16(longint'(item.prompt.q) >>> shift);
      power = i_s * i_s + q_s * q_s;
      diff = i_s * i_s - q_s * q_s;
      dot = i_s * chans[c].i_prev + q_s * chans[c].q_prev;

      // phase-lock indicator
      chans[c].diff_filt = chans[c].diff_filt + ((diff - chans[c].diff_filt) >>> cfg.pli_shift);
      chans[c].pow_filt = chans[c].pow_filt + ((power - chans[c].pow_filt) >>> cfg.pli_shift);
      pl = (256 * chans[c].diff_filt) > (longint'(cfg.pli_frac) * chans[c].pow_filt);

      // discriminator step
      phase_step = (int'(item.phase_err) - chans[c].phase_err_prev) & 'hFFFF;
      if (phase_step >= 32768) begin
        phase_step = 65536 - phase_step;
      end
      step = chans[c].state == 2 && chans[c].was_pll && phase_step > cfg.slip_thr;

      // bit sync
      eligible = item.mode == ModeCa && !chans[c].bit_sync && chans[c].code_lock &&
          chans[c].started && chans[c].period_prev < 20 &&
          int'(item.period) == (chans[c].period_prev + 1) % 20;
      declare = 0;
      best = 0;
      if (eligible) begin
        if (dot < 0) begin
          if (chans[c].hist[chans[c].period_prev] < 255) begin
            chans[c].hist[chans[c].period_prev]++;
          end
          if (chans[c].total < 65535) begin
            chans[c].total++;
          end
        end
        best_value = -1;
        for (int k = 0; k < 20; k++) begin
          if (chans[c].hist[k] > best_value) begin
            best_value = chans[c].hist[k];
            best = k;
          end
        end
        second = 0;
        for (int k = 0; k < 20; k++) begin
          if (k != best && chans[c].hist[k] > second) begin
            second = chans[c].hist[k];
          end
        end
        declare = chans[c].total >= cfg.bs_min && best_value - second >= cfg.bs_margin;
      end

      // moment window
      p = power >> 10;
      sample = ((longint'(item.block) & 'hFF_FFFF) << 8) | longint'(item.offset);
      close = 0;
      if (chans[c].have_sample) begin
        chans[c].sum2 += p;
        chans[c].sum4 += p * p;
        chans[c].span = (chans[c].span + sample - chans[c].sample_prev) & 'hFFFF_FFFF;
        chans[c].count++;
        chans[c].m2 += real'(power);
        chans[c].m4 += real'(power) * real'(power);
        chans[c].time_sum += real'((sample - chans[c].sample_prev) & 'hFFFF_FFFF) / SampleRate;
        close = chans[c].count >= (1 << cfg.cn0_win);
      end
      chans[c].sample_prev = sample;
      chans[c].have_sample = 1;
      if (close) begin
        window_t w;
        real     m2;
        real     m4;
        real     pd;
        m2 = chans[c].m2 / chans[c].count;
        m4 = chans[c].m4 / chans[c].count;
        pd = 2.0 * m2 * m2 - m4;
        pd = (pd > 0.0) ? $sqrt(pd) : 0.0;
        w.chan = c;
        w.cn0 = estimate(chans[c].sum2, chans[c].sum4, chans[c].span, cfg.cn0_win);
        w.exact_db = (pd > 0.0 && m2 > pd) ?
            10.0 * $log10(pd / (m2 - pd) * chans[c].count / chans[c].time_sum) : 0.0;
        windows.push_back(w);
        if (verbose) begin
          $display("model window chan %0d cn0 %0d s2 %0d s4 %0d span %0d k %0d", c, w.cn0,
                   chans[c].sum2, chans[c].sum4, chans[c].span, cfg.cn0_win);
        end
        chans[c].cn0   = w.cn0;
        chans[c].fresh = 1;
      end
      if (close || declare) begin
        chans[c].sum2 = 0;
        chans[c].sum4 = 0;
        chans[c].span = 0;
        chans[c].count = 0;
        chans[c].m2 = 0.0;
        chans[c].m4 = 0.0;
        chans[c].time_sum = 0.0;
      end
      if (declare) begin
        chans[c].have_sample = 0;
      end

      // lock state
      run  = pl ? ((chans[c].run < 255) ? chans[c].run + 1 : 255) : 0;
      loss = pl ? 0 : ((chans[c].loss < 255) ? chans[c].loss + 1 : 255);
      if (!chans[c].code_lock) begin
        next = 0;
      end else if (chans[c].state == 0) begin
        next = 1;
      end else if (chans[c].state == 1) begin
        next = (run >= cfg.pll_on) ? 2 : 1;
      end else begin
        next = (loss >= cfg.pll_off) ? 1 : 2;
      end
      loss_slip = chans[c].state == 2 && next != 2;
      handover = chans[c].started && chans[c].mode_prev != int'(ModeCl) && item.mode == ModeCl &&
          item.prompt.i < 0;

      out = '0;
      out.chan = item.chan;
      out.flags.phase_lock = pl;
      out.flags.code_lock = chans[c].code_lock;
      out.flags.bit_sync = chans[c].bit_sync || declare;
      out.flags.slip = step || loss_slip || handover;
      out.flags.state = lock_state_e'(next);
      out.cn0 = Cn0W'(cn0_out);
      out.align_valid = declare;
      if (declare) begin
        out.period_adj = period_count_t'((20 - best) % 20);
        out.int_len = int_len_t'(cfg.bs_int_len);
      end

      // stored values for the next dump
      chans[c].was_pll = chans[c].state == 2;
      chans[c].state = next;
      chans[c].run = run;
      chans[c].loss = loss;
      chans[c].started = 1;
      chans[c].mode_prev = int'(item.mode);
      chans[c].phase_err_prev = int'(item.phase_err) & 'hFFFF;
      chans[c].i_prev = i_s;
      chans[c].q_prev = q_s;
      chans[c].period_prev = int'(item.period);
      chans[c].bit_sync = chans[c].bit_sync || declare;
      return out;
    endfunction

  endclass

  // synthetic prompts of one channel
  class lock_source;
    lock_gauss  rng;
    int         chan;
    chan_mode_e mode;
    real        amplitude;
    real        sigma;
    real        phase;
    real        freq;
    int         periods;
    int         bit_edge;
    int         bit_index_prev;
    int         bit_sign;
    longint     sample;
    longint     period_total;
    real        step_pending;
    bit         data_on;

    function new(int c, longint unsigned seed);
      rng = new(seed);
      chan = c;
      mode = ModeCa;
      amplitude = 1048576.0;
      sigma = 0.0;
      phase = 0.0;
      freq = 0.0;
      periods = 1;
      bit_edge = 0;
      bit_index_prev = -1;
      bit_sign = 1;
      sample = longint'(rng.next() >> 40);
      period_total = longint'(rng.next() % 20);
      step_pending = 0.0;
      data_on = 1;
    endfunction

    // noise for a carrier-to-noise density item dB-Hz over the dump length
    function void set_cn0(real db);
      real snr;
      snr   = $pow(10.0, db / 10.0) * periods * 1.0e-3;
      sigma = amplitude / $sqrt(2.0 * snr);
    endfunction

    function lock_in_t next();
      lock_in_t item;
      real      i_value;
      real      q_value;
      real      err;
      int       sign;
      int       bit_index;

      // one data bit per 20 periods, edges where the period count equals bit_edge
      bit_index = int'((period_total - bit_edge + 2000) / 20);
      if (bit_index != bit_index_prev) begin
        bit_sign = (data_on && rng.uniform() < 0.5) ? -1 : 1;
        bit_index_prev = bit_index;
      end
      sign = bit_sign;
      phase += freq + step_pending;
      step_pending = 0.0;
      i_value = sign * amplitude * $cos(2.0 * Pi * phase) + sigma * rng.normal();
      q_value = sign * amplitude * $sin(2.0 * Pi * phase) + sigma * rng.normal();
      err = $atan2(q_value, (i_value == 0.0) ? 1.0e-9 : i_value) / (2.0 * Pi);
      if (err > 0.25) begin
        err -= 0.5;
      end else if (err < -0.25) begin
        err += 0.5;
      end
      period_total += periods;
      sample += longint'(16368 * periods) + longint'(rng.next() % 3) - 1;

      item = '0;
      item.chan = channel_t'(chan);
      item.mode = mode;
      item.block = block_t'(sample >> 8);
      item.offset = offset_t'(sample & 255);
      item.period = period_count_t'(period_total % 20);
      item.prompt.i = AccW'(longint'(i_value));
      item.prompt.q = AccW'(longint'(q_value));
      item.phase_err = DiscW'(int'(err * 65536.0));
      item.code_err = DiscW'(int'(rng.normal() * 300.0));
      return item;
    endfunction
  endclass

endpackage
