package hwk_model_acq_pkg;

  import hwk_pkg::*;
  import hwk_model_fft_pkg::*;

  localparam int unsigned SnapInputs = 327_360;
  localparam int unsigned AlignHeadroom = 6;
  localparam int unsigned PeakExclusion = 2;
  localparam int unsigned RecordWords = 8;

  typedef logic [63:0] acq_record_t[RecordWords];

  typedef struct {
    int unsigned prn;
    bit          acc_sat;
    bit          prod_sat;
    bit          fft_sat;
    longint unsigned peak;
    longint unsigned second;
    longint unsigned noise;
    int unsigned lag;
    int unsigned bin;
    int          rate;
    int          reference;
  } acq_result_t;

  function automatic int carrier_cos(int index);
    return $rtoi($floor(127.0 * $cos(2.0 * Pi * real'(index) / 256.0) + 0.5));
  endfunction

  function automatic int carrier_sin(int index);
    return $rtoi($floor(127.0 * $sin(2.0 * Pi * real'(index) / 256.0) + 0.5));
  endfunction

  function automatic int reverse8(int value);
    int result;
    result = 0;
    for (int b = 0; b < 8; b++) result[7-b] = value[b];
    return result;
  endfunction

  function automatic int level(logic [3:0] code);
    return 2 * int'($signed(code)) + 1;
  endfunction

  // snapshot decimator of one band
  class hwk_model_snap;
    int         table_cos[256];
    int         table_sin[256];
    snap_word_t words[SnapWords];

    function new();
      for (int k = 0; k < 256; k++) begin
        table_cos[k] = carrier_cos(k);
        table_sin[k] = carrier_sin(k);
      end
    endfunction

    static function int requantize(int sum, int shift);
      int code;
      code = sum >>> (shift + 1);
      if (code > 7) code = 7;
      if (code < -8) code = -8;
      return code;
    endfunction

    // inputs are {i, q} codes of samples S to S + 327359
    function void capture(ref byte unsigned inputs[$], input longint offset, input int if_rate,
                          input int shift);
      int unsigned theta;
      int sum_i;
      int sum_q;
      int output_index;
      int phase;

      theta = 0;
      sum_i = 0;
      sum_q = 0;
      output_index = 0;
      phase = 0;
      for (int n = 0; n < SnapInputs; n++) begin
        logic [7:0] pair;
        int x_i;
        int x_q;
        int unsigned index;
        sample_t sample;

        pair = inputs[offset+n];
        x_i = level(pair[7:4]);
        x_q = level(pair[3:0]);
        index = (theta + (reverse8(n % 256) << 16)) >> 24;
        sum_i += x_i * table_cos[index] + x_q * table_sin[index];
        sum_q += x_q * table_cos[index] - x_i * table_sin[index];
        theta += if_rate;

        // dump when the 10-bit phase wraps
        if (phase + 128 >= 1023) begin
          sample.i = sample_code_t'(requantize(sum_i, shift));
          sample.q = sample_code_t'(requantize(sum_q, shift));
          words[output_index/4][output_index%4] = sample;
          output_index++;
          sum_i = 0;
          sum_q = 0;
          phase = phase + 128 - 1023;
        end else begin
          phase += 128;
        end
      end
    endfunction
  endclass

  // frequency-domain search of one snapshot band
  class hwk_model_acq;
    hwk_model_fft fft;
    int           table_cos[256];
    int           table_sin[256];

    // request
    bit          band;
    bit          code;
    int          centre;
    int          step;
    int          bin_count;
    int          length;
    fft_sched_t  sched_fwd;
    fft_sched_t  sched_inv;
    int          product_shift;

    snap_word_t  snapshot[SnapWords];

    // per-frame observations, kept for the alignment checks
    int          frame_total[$];
    longint unsigned bin_peak[$];
    longint unsigned sums[FftPoints];

    function new();
      fft = new();
      for (int k = 0; k < 256; k++) begin
        table_cos[k] = carrier_cos(k);
        table_sin[k] = carrier_sin(k);
      end
      bin_count = 21;
      length = 10;
      step = 1048576;
      sched_fwd = '1;
      sched_inv = '1;
    endfunction

    function int bin_rate(int bin);
      return centre + (bin - bin_count / 2) * step;
    endfunction

    static function int sat16(longint value, ref bit flag);
      if (value > 32767) begin
        flag = 1'b1;
        return 32767;
      end
      if (value < -32768) begin
        flag = 1'b1;
        return -32768;
      end
      return int'(value);
    endfunction

    static function longint unsigned sat32u(longint value, ref bit flag);
      if (value > longint'(32'hFFFF_FFFF)) begin
        flag = 1'b1;
        return 64'hFFFF_FFFF;
      end
      return longint'(value);
    endfunction

    static function longint rnd(longint value, int shift);
      if (shift == 0) return value;
      return (value + (longint'(1) << (shift - 1))) >>> shift;
    endfunction

    // conjugated code spectrum of one PRN
    function void code_spectrum(input int prn, output fft_frame_t spectrum, output int exponent,
                                ref bit fft_sat);
      fft_frame_t frame;
      fft_frame_t outputs;
      bit chips[];
      bit clipped;
      bit unused;

      chips = new[1023];
      code_chips(prn, chips);
      for (int m = 0; m < FftPoints; m++) begin
        frame[m].re = chips[(m * 1023) / 2048] ? -16'sd127 : 16'sd127;
        frame[m].im = '0;
      end
      fft.transform(frame, 1'b0, sched_fwd, sched_inv, outputs, exponent, clipped);
      fft_sat |= clipped;
      unused = 1'b0;
      for (int k = 0; k < FftPoints; k++) begin
        spectrum[k].re = outputs[k].re;
        spectrum[k].im = fft_data_t'(sat16(-longint'(outputs[k].im), unused));
      end
    endfunction

    static function void code_chips(int prn, ref bit chips[]);
      bit period[CaLength];
      hwk_model_code_pkg::ca_chips(prn, period);
      foreach (period[k]) chips[k] = period[k];
    endfunction

    // wiped-off millisecond of one bin
    function void wipe_off(input int rate, input int ms, output fft_frame_t frame);
      for (int m = 0; m < FftPoints; m++) begin
        longint unsigned s;
        int unsigned phi;
        int index;
        sample_t sample;
        int x_i;
        int x_q;
        int c;
        int d;

        s = longint'(2048 * ms + m);
        phi = 32'(longint'(rate) * longint'(s));
        index = phi >> 24;
        sample = snapshot[(2048*ms+m)/4][m%4];
        x_i = 2 * int'(sample.i) + 1;
        x_q = 2 * int'(sample.q) + 1;
        c = table_cos[index];
        d = table_sin[index];
        frame[m].re = fft_data_t'(x_i * c + x_q * d);
        frame[m].im = fft_data_t'(x_q * c - x_i * d);
      end
    endfunction

    function void search_prn(input int prn, output acq_result_t result);
      fft_frame_t spectrum;
      int code_exp;
      int reference;
      bit fft_sat;
      bit prod_sat;
      bit acc_sat;

      fft_sat = 1'b0;
      prod_sat = 1'b0;
      acc_sat = 1'b0;
      frame_total.delete();
      bin_peak.delete();
      code_spectrum(prn, spectrum, code_exp, fft_sat);

      result = '{prn: prn, acc_sat: 0, prod_sat: 0, fft_sat: 0, peak: 0, second: 0, noise: 0,
                 lag: 0, bin: 0, rate: 0, reference: 0};
      for (int bin = 0; bin < bin_count; bin++) begin
        longint unsigned peak;
        longint unsigned second;
        longint unsigned total;
        int lag;

        for (int ms = 0; ms < length; ms++) begin
          fft_frame_t frame;
          fft_frame_t forward;
          fft_frame_t product;
          fft_frame_t lags;
          int forward_exp;
          int inverse_exp;
          int total_exp;
          int shift;
          bit clipped;

          wipe_off(bin_rate(bin), ms, frame);
          fft.transform(frame, 1'b0, sched_fwd, sched_inv, forward, forward_exp, clipped);
          fft_sat |= clipped;

          // conjugate multiply
          for (int k = 0; k < FftPoints; k++) begin
            longint fr;
            longint fi;
            longint cr;
            longint ci;
            fr = forward[k].re;
            fi = forward[k].im;
            cr = spectrum[k].re;
            ci = spectrum[k].im;
            product[k].re = fft_data_t'(sat16(rnd(fr * cr - fi * ci, product_shift), prod_sat));
            product[k].im = fft_data_t'(sat16(rnd(fr * ci + fi * cr, product_shift), prod_sat));
          end
          fft.transform(product, 1'b1, sched_fwd, sched_inv, lags, inverse_exp, clipped);
          fft_sat |= clipped;

          // power, alignment and accumulation
          total_exp = forward_exp + code_exp + inverse_exp;
          if (bin == 0 && ms == 0) reference = total_exp;
          frame_total.push_back(total_exp);
          shift = 2 * (total_exp - reference) - int'(AlignHeadroom);
          for (int l = 0; l < FftPoints; l++) begin
            longint unsigned power;
            longint unsigned aligned;
            power = longint'(lags[l].re) * longint'(lags[l].re)
                + longint'(lags[l].im) * longint'(lags[l].im);
            if (shift >= 0) aligned = sat32u(longint'(power << shift), acc_sat);
            else if (shift <= -32) aligned = 0;
            else aligned = power >> (-shift);
            if (shift >= 32 && power != 0) begin
              aligned = 64'hFFFF_FFFF;
              acc_sat = 1'b1;
            end
            if (ms == 0) sums[l] = aligned;
            else sums[l] = sat32u(longint'(sums[l] + aligned), acc_sat);
          end
        end

        // peak, second peak and noise floor
        peak = 0;
        lag = 0;
        total = 0;
        for (int l = 0; l < FftPoints; l++) begin
          if (sums[l] > peak) begin
            peak = sums[l];
            lag = l;
          end
          total += sums[l];
        end
        second = 0;
        for (int l = 0; l < FftPoints; l++) begin
          int distance;
          distance = (l > lag) ? l - lag : lag - l;
          if (FftPoints - distance < distance) distance = FftPoints - distance;
          if (distance > int'(PeakExclusion) && sums[l] > second) second = sums[l];
        end
        bin_peak.push_back(peak);
        if (bin == 0 || peak > result.peak) begin
          result.peak = peak;
          result.second = second;
          result.noise = total / FftPoints;
          result.lag = lag;
          result.bin = bin;
          result.rate = bin_rate(bin);
        end
      end
      result.reference = reference;
      result.fft_sat = fft_sat;
      result.prod_sat = prod_sat;
      result.acc_sat = acc_sat;
    endfunction

    function void pack(input acq_result_t result, input int unsigned count,
                       input longint unsigned start, output acq_record_t words);
      foreach (words[k]) words[k] = '0;
      words[0][31:0] = count;
      words[0][37:32] = 6'(result.prn);
      words[0][40] = band;
      words[0][41] = code;
      words[0][56] = result.acc_sat;
      words[0][57] = result.prod_sat;
      words[0][58] = result.fft_sat;
      words[1] = start;
      words[2][31:0] = 32'(result.peak);
      words[2][63:32] = 32'(result.second);
      words[3][31:0] = 32'(result.noise);
      words[3][42:32] = 11'(result.lag);
      words[3][53:48] = 6'(result.bin);
      words[4][31:0] = 32'(result.rate);
      words[4][38:32] = 7'(result.reference);
      words[4][44:40] = 5'(product_shift);
      words[5][5:0] = 6'(bin_count);
      words[5][12:8] = 5'(length);
    endfunction
  endclass

  localparam int unsigned CmPositions = 40960;
  localparam int unsigned CmSegment = 1024;
  localparam int unsigned CmPeakExclusion = 4;
  localparam logic [26:0] CmPolyReset = 27'o0445112474;

  function automatic longint floor_div(longint value, longint divisor);
    longint quotient;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient--;
    return quotient;
  endfunction

  // CM search of the L2 snapshot over a window of code positions
  class hwk_model_acq_cm extends hwk_model_acq;
    logic [26:0] poly;
    logic [26:0] cm_state;
    int          width_exp;
    bit          source_l1;
    int          source_chan;
    int          status;
    int          window_start;
    int          anchor;
    bit          chips[];

    function new();
      super.new();
      band = 1'b1;
      code = 1'b1;
      poly = CmPolyReset;
      width_exp = 10;
    endfunction

    function int window_width();
      return 1 << width_exp;
    endfunction

    function void host_window(int window_chip);
      source_l1 = 1'b0;
      source_chan = 0;
      window_start = (4096 * window_chip + 1022) / 1023;
      anchor = (window_start + window_width() - 1) % CmPositions;
    endfunction

    // window and Doppler centre from the source channel's snapshot latch
    function void latch_window(int chan, latch_t latch, int l1_if_rate);
      longint position;
      longint doppler;
      source_l1 = 1'b1;
      source_chan = chan;
      position = 2048 * longint'(latch.nco.code_period)
          + (2048 * longint'(latch.nco.code_chip) + longint'(latch.nco.code_frac >> 21)) / 1023;
      window_start = int'((position - window_width() / 2 + CmPositions) % CmPositions);
      anchor = (window_start + window_width() - 1) % CmPositions;
      doppler = longint'(latch.rates.carr_rate) - longint'(l1_if_rate);
      centre = int'(32'(floor_div(1395 * doppler + 112, 224)));
    endfunction

    function int position_of(int lag);
      return (anchor - lag + CmPositions) % CmPositions;
    endfunction

    function void code_frame(int segment, output fft_frame_t frame);
      for (int m = 0; m < FftPoints; m++) frame[m] = '0;
      for (int m = 0; m < CmSegment; m++) begin
        int u;
        int k;
        u = (anchor + CmSegment * segment + m) % CmPositions;
        k = (1023 * u) / 2048;
        if (k % 2 == 0) frame[m].re = chips[k/2] ? -16'sd127 : 16'sd127;
      end
    endfunction

    function void segment_spectrum(int segment, output fft_frame_t spectrum, output int exponent,
                                   ref bit fft_sat);
      fft_frame_t frame;
      fft_frame_t outputs;
      bit clipped;
      bit unused;
      code_frame(segment, frame);
      fft.transform(frame, 1'b0, sched_fwd, sched_inv, outputs, exponent, clipped);
      fft_sat |= clipped;
      unused = 1'b0;
      for (int k = 0; k < FftPoints; k++) begin
        spectrum[k].re = outputs[k].re;
        spectrum[k].im = fft_data_t'(sat16(-longint'(outputs[k].im), unused));
      end
    endfunction

    // signal frame of one segment, which overlaps the next by half
    function void wipe_segment(int rate, int segment, output fft_frame_t frame);
      for (int m = 0; m < FftPoints; m++) begin
        longint s;
        int unsigned phi;
        int index;
        sample_t sample;
        int x_i;
        int x_q;
        s = longint'(CmSegment * segment + m);
        phi = 32'(longint'(rate) * s);
        index = phi >> 24;
        sample = snapshot[s/4][s%4];
        x_i = 2 * int'(sample.i) + 1;
        x_q = 2 * int'(sample.q) + 1;
        frame[m].re = fft_data_t'(x_i * table_cos[index] + x_q * table_sin[index]);
        frame[m].im = fft_data_t'(x_q * table_cos[index] - x_i * table_sin[index]);
      end
    endfunction

    function void search_cm(input int prn, output acq_result_t result);
      int reference;
      bit fft_sat;
      bit prod_sat;
      bit acc_sat;
      logic [26:0] state;

      result = '{prn: prn, acc_sat: 0, prod_sat: 0, fft_sat: 0, peak: 0, second: 0, noise: 0,
                 lag: 0, bin: 0, rate: 0, reference: 0};
      frame_total.delete();
      bin_peak.delete();
      if (status != 0) return;

      chips = new[CmLength];
      state = cm_state;
      for (int j = 0; j < CmLength; j++) begin
        chips[j] = state[0];
        state = (state >> 1) ^ (state[0] ? poly : 27'd0);
      end
      fft_sat = 1'b0;
      prod_sat = 1'b0;
      acc_sat = 1'b0;
      for (int bin = 0; bin < bin_count; bin++) begin
        longint unsigned peak;
        longint unsigned second;
        longint unsigned total;
        int lag;

        for (int segment = 0; segment < length; segment++) begin
          fft_frame_t spectrum;
          fft_frame_t frame;
          fft_frame_t forward;
          fft_frame_t product;
          fft_frame_t lags;
          int code_exp;
          int forward_exp;
          int inverse_exp;
          int total_exp;
          int shift;
          bit clipped;

          segment_spectrum(segment, spectrum, code_exp, fft_sat);
          wipe_segment(bin_rate(bin), segment, frame);
          fft.transform(frame, 1'b0, sched_fwd, sched_inv, forward, forward_exp, clipped);
          fft_sat |= clipped;
          for (int k = 0; k < FftPoints; k++) begin
            longint fr;
            longint fi;
            longint cr;
            longint ci;
            fr = forward[k].re;
            fi = forward[k].im;
            cr = spectrum[k].re;
            ci = spectrum[k].im;
            product[k].re = fft_data_t'(sat16(rnd(fr * cr - fi * ci, product_shift), prod_sat));
            product[k].im = fft_data_t'(sat16(rnd(fr * ci + fi * cr, product_shift), prod_sat));
          end
          fft.transform(product, 1'b1, sched_fwd, sched_inv, lags, inverse_exp, clipped);
          fft_sat |= clipped;

          total_exp = forward_exp + code_exp + inverse_exp;
          if (bin == 0 && segment == 0) reference = total_exp;
          frame_total.push_back(total_exp);
          shift = 2 * (total_exp - reference) - int'(AlignHeadroom);
          for (int l = 0; l < FftPoints; l++) begin
            longint unsigned power;
            longint unsigned aligned;
            power = longint'(lags[l].re) * longint'(lags[l].re)
                + longint'(lags[l].im) * longint'(lags[l].im);
            if (shift >= 0) aligned = sat32u(longint'(power << shift), acc_sat);
            else if (shift <= -32) aligned = 0;
            else aligned = power >> (-shift);
            if (shift >= 32 && power != 0) begin
              aligned = 64'hFFFF_FFFF;
              acc_sat = 1'b1;
            end
            if (segment == 0) sums[l] = aligned;
            else sums[l] = sat32u(longint'(sums[l] + aligned), acc_sat);
          end
        end

        // only the window's lags take part
        peak = 0;
        lag = 0;
        total = 0;
        for (int l = 0; l < window_width(); l++) begin
          if (sums[l] > peak) begin
            peak = sums[l];
            lag = l;
          end
          total += sums[l];
        end
        second = 0;
        for (int l = 0; l < window_width(); l++) begin
          int distance;
          distance = (l > lag) ? l - lag : lag - l;
          if (distance > int'(CmPeakExclusion) && sums[l] > second) second = sums[l];
        end
        bin_peak.push_back(peak);
        if (bin == 0 || peak > result.peak) begin
          result.peak = peak;
          result.second = second;
          result.noise = total / longint'(window_width());
          result.lag = lag;
          result.bin = bin;
          result.rate = bin_rate(bin);
        end
      end
      result.reference = reference;
      result.fft_sat = fft_sat;
      result.prod_sat = prod_sat;
      result.acc_sat = acc_sat;
    endfunction

    function void pack_cm(input acq_result_t result, input int unsigned count,
                          input longint unsigned start, output acq_record_t words);
      int position;
      pack(result, count, start, words);
      if (status != 0) begin
        words[0][51:48] = 4'(status);
        for (int k = 2; k < 5; k++) words[k] = '0;
        words[6][52] = source_l1;
        words[6][60:56] = 5'(source_chan);
        return;
      end
      position = position_of(int'(result.lag));
      words[6][15:0] = 16'(position);
      words[6][29:16] = 14'((1023 * position) / 4096);
      words[6][47:32] = 16'(window_start);
      words[6][51:48] = 4'(width_exp);
      words[6][52] = source_l1;
      words[6][60:56] = source_l1 ? 5'(source_chan) : 5'd0;
      words[7][31:0] = 32'(centre);
    endfunction
  endclass

endpackage
