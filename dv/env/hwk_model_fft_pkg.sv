package hwk_model_fft_pkg;

  import hwk_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int TwiddleScale = 32768;
  localparam int TwiddleLimit = 32767;

  // reset values of the acquisition's schedule registers, chosen by EVM
  localparam fft_sched_t FftSchedFwdReset = 11'b010_1010_1011;
  localparam fft_sched_t FftSchedInvReset = 11'b111_1010_1010;

  typedef fft_cplx_t fft_frame_t[FftPoints];

  // double-precision spectrum for error measurements
  typedef struct {
    real re;
    real im;
  } fft_real_t;

  typedef fft_real_t fft_spectrum_t[FftPoints];

  function automatic int clrsb16(int value);
    int count;
    count = 0;
    for (int b = 14; b >= 0; b--) begin
      if (value[b] != value[15]) break;
      count++;
    end
    return count;
  endfunction

  function automatic int bitrev11(int index);
    int result;
    result = 0;
    for (int b = 0; b < FftStages; b++) begin
      result[FftStages-1-b] = index[b];
    end
    return result;
  endfunction

  // nearest integer to value / 2^shift, ties to even
  function automatic longint round_even(longint value, int shift);
    longint quotient;
    longint remainder;
    longint half;
    if (shift == 0) return value;
    quotient = value >>> shift;
    remainder = value - (quotient <<< shift);
    half = longint'(1) << (shift - 1);
    if (remainder > half || (remainder == half && quotient[0])) quotient++;
    return quotient;
  endfunction

  // twiddle component of 32768 times an exact cosine or sine
  function automatic int twiddle_value(real value);
    int result;
    result = int'($floor(real'(TwiddleScale) * value + 0.5));
    if (result > TwiddleLimit) result = TwiddleLimit;
    if (result < -TwiddleLimit) result = -TwiddleLimit;
    return result;
  endfunction

  // bit-accurate engine model
  class hwk_model_fft;

    typedef enum int {
      KeepElement,
      RotateElement,
      MultiplyElement
    } action_e;

    // Components are held in quarter units, four times their value, because stages 1, 3, 5, 7
    // and 9 pass one fraction bit to the stage after them, stage 10 passes two, and stages 2,
    // 4, 6 and 8 keep two from their butterflies into their products.
    localparam int QuarterBits = 2;
    localparam longint QuarterMin = -4 * 32768;

    int      twiddle_cos[FftPoints];
    int      twiddle_sin[FftPoints];
    action_e action     [FftStages] [FftPoints];
    int      angle      [FftStages] [FftPoints];
    int      reversed   [FftPoints];
    longint  data_re    [FftPoints];
    longint  data_im    [FftPoints];
    bit      saturated;

    // twiddles of every pair indexed on the 2048-point circle
    function new();
      for (int e = 0; e < FftPoints; e++) begin
        twiddle_cos[e] = twiddle_value($cos(2.0 * Pi * e / FftPoints));
        twiddle_sin[e] = twiddle_value($sin(2.0 * Pi * e / FftPoints));
        reversed[e] = bitrev11(e);
      end

      for (int s = 1; s < FftStages; s++) begin
        int block;
        block = FftPoints >> (2 * ((s - 1) / 2));
        for (int n = 0; n < FftPoints; n++) begin
          int offset;
          int k1;
          int k2;
          int n3;
          int e;
          offset = n % block;
          k1 = (offset / (block / 2)) % 2;
          k2 = (offset / (block / 4)) % 2;
          n3 = offset % (block / 4);
          action[s][n] = KeepElement;
          angle[s][n] = 0;
          if (s % 2 == 1) begin
            if (k1 == 1 && k2 == 1) action[s][n] = RotateElement;
          end else begin
            e = n3 * (k1 + 2 * k2);
            if (e == block / 4) begin
              action[s][n] = RotateElement;
            end else if (e != 0) begin
              action[s][n] = MultiplyElement;
              angle[s][n]  = e * (FftPoints / block);
            end
          end
        end
      end
    endfunction

    // fraction bits that a stage passes on
    function int fraction_bits(int stage);
      if (stage == FftStages - 1) return 2;
      if (stage % 2 == 1 && stage < FftStages) return 1;
      return 0;
    endfunction

    // fraction bits that an even stage keeps from its butterflies into its products
    function int kept_bits(int stage);
      if (stage % 2 == 0 && stage < FftStages - 1) return 2;
      return fraction_bits(stage);
    endfunction

    // clip a value in quarter units to the format of a stage's output
    function longint clip(longint value, int fraction);
      longint high;
      high = 4 * 32768 - (longint'(1) << (QuarterBits - fraction));
      if (value > high) begin
        saturated = 1'b1;
        return high;
      end
      if (value < QuarterMin) begin
        saturated = 1'b1;
        return QuarterMin;
      end
      return value;
    endfunction

    // value / 2^shift rounded to the stage's output format, ties to even, in quarter units
    function longint quantize(longint value, int shift, int fraction);
      return clip(round_even(value, shift + QuarterBits - fraction) <<< (QuarterBits - fraction),
                  fraction);
    endfunction

    // -j for a forward frame, +j for an inverse frame
    function void rotate_quarter(int index, bit inverse, int fraction);
      longint re;
      longint im;
      re = data_re[index];
      im = data_im[index];
      if (inverse) begin
        data_re[index] = clip(-im, fraction);
        data_im[index] = re;
      end else begin
        data_re[index] = im;
        data_im[index] = clip(-re, fraction);
      end
    endfunction

    // the products keep the fraction bits that the stage passes on
    function void multiply(int index, int position, bit inverse, int fraction);
      longint ar;
      longint ai;
      longint wr;
      longint wi;
      ar = data_re[index];
      ai = data_im[index];
      wr = twiddle_cos[position];
      wi = inverse ? twiddle_sin[position] : -twiddle_sin[position];
      data_re[index] = quantize(ar * wr - ai * wi, 15, fraction);
      data_im[index] = quantize(ar * wi + ai * wr, 15, fraction);
    endfunction

    function void transform(input fft_frame_t frame, input bit inverse, input fft_sched_t sched_fwd,
                            input fft_sched_t sched_inv, output fft_frame_t outputs,
                            output int exponent, output bit sat);
      fft_sched_t sched;
      int norm;
      int shifts;

      sched = inverse ? sched_inv : sched_fwd;
      saturated = 1'b0;

      // normalization
      norm = 15;
      for (int n = 0; n < FftPoints; n++) begin
        norm = (clrsb16(int'(frame[n].re)) < norm) ? clrsb16(int'(frame[n].re)) : norm;
        norm = (clrsb16(int'(frame[n].im)) < norm) ? clrsb16(int'(frame[n].im)) : norm;
      end
      for (int n = 0; n < FftPoints; n++) begin
        data_re[n] = longint'(frame[n].re) <<< (norm + QuarterBits);
        data_im[n] = longint'(frame[n].im) <<< (norm + QuarterBits);
      end

      // stages
      shifts = 0;
      for (int s = 1; s <= FftStages; s++) begin
        int half;
        int shift;
        int fraction;
        int kept;
        shift = int'(sched[s-1]);
        shifts += shift;
        half = FftPoints >> s;
        fraction = fraction_bits(s);
        kept = kept_bits(s);
        for (int base = 0; base < FftPoints; base += 2 * half) begin
          for (int p = base; p < base + half; p++) begin
            longint sum_re;
            longint sum_im;
            longint diff_re;
            longint diff_im;
            sum_re = data_re[p] + data_re[p+half];
            sum_im = data_im[p] + data_im[p+half];
            diff_re = data_re[p] - data_re[p+half];
            diff_im = data_im[p] - data_im[p+half];
            data_re[p] = quantize(sum_re, shift, kept);
            data_im[p] = quantize(sum_im, shift, kept);
            data_re[p+half] = quantize(diff_re, shift, kept);
            data_im[p+half] = quantize(diff_im, shift, kept);
          end
        end
        if (s == FftStages) break;

        for (int n = 0; n < FftPoints; n++) begin
          if (kept != fraction && action[s][n] != MultiplyElement) begin
            data_re[n] = quantize(data_re[n], 0, fraction);
            data_im[n] = quantize(data_im[n], 0, fraction);
          end
          case (action[s][n])
            RotateElement: rotate_quarter(n, inverse, fraction);
            MultiplyElement: multiply(n, angle[s][n], inverse, fraction);
            default: ;
          endcase
        end
      end

      for (int k = 0; k < FftPoints; k++) begin
        outputs[k].re = fft_data_t'(data_re[reversed[k]] >>> QuarterBits);
        outputs[k].im = fft_data_t'(data_im[reversed[k]] >>> QuarterBits);
      end
      exponent = shifts - norm;
      sat = saturated;
    endfunction

  endclass

  // error vector energy of one frame, scaled by 2^exponent, against a reference spectrum
  function automatic void error_energy(input fft_frame_t outputs, input int exponent,
                                       input fft_spectrum_t reference, inout real error,
                                       inout real power);
    real scale;
    real dr;
    real di;
    scale = 2.0 ** exponent;
    for (int k = 0; k < FftPoints; k++) begin
      dr = scale * real'(int'(outputs[k].re)) - reference[k].re;
      di = scale * real'(int'(outputs[k].im)) - reference[k].im;
      error += dr * dr + di * di;
      power += reference[k].re * reference[k].re + reference[k].im * reference[k].im;
    end
  endfunction

  function automatic real evm_db(real error, real power);
    return 10.0 * $log10(error / power);
  endfunction

endpackage
