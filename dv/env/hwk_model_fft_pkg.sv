package hwk_model_fft_pkg;

  import hwk_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam int TwiddleScale = 32767;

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

  // bit-accurate engine model
  class hwk_model_fft;

    typedef enum int {
      KeepElement,
      RotateElement,
      MultiplyElement
    } action_e;

    int      twiddle_cos[FftPoints];
    int      twiddle_sin[FftPoints];
    action_e action     [FftStages] [FftPoints];
    int      angle      [FftStages] [FftPoints];
    int      reversed   [FftPoints];
    int      data_re    [FftPoints];
    int      data_im    [FftPoints];
    bit      saturated;

    // twiddles of every pair indexed on the 2048-point circle
    function new();
      for (int e = 0; e < FftPoints; e++) begin
        twiddle_cos[e] = int'($floor(real'(TwiddleScale) * $cos(2.0 * Pi * e / FftPoints) + 0.5));
        twiddle_sin[e] = int'($floor(real'(TwiddleScale) * $sin(2.0 * Pi * e / FftPoints) + 0.5));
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

    function int sat16(longint value);
      if (value > 32767) begin
        saturated = 1'b1;
        return 32767;
      end
      if (value < -32768) begin
        saturated = 1'b1;
        return -32768;
      end
      return int'(value);
    endfunction

    static function longint rnd(longint value, int shift);
      if (shift == 0) return value;
      return (value + (longint'(1) << (shift - 1))) >>> shift;
    endfunction

    // -j for a forward frame, +j for an inverse frame
    function void rotate_quarter(int index, bit inverse);
      int re;
      int im;
      re = data_re[index];
      im = data_im[index];
      if (inverse) begin
        data_re[index] = sat16(-longint'(im));
        data_im[index] = re;
      end else begin
        data_re[index] = im;
        data_im[index] = sat16(-longint'(re));
      end
    endfunction

    function void multiply(int index, int position, bit inverse);
      longint ar;
      longint ai;
      longint wr;
      longint wi;
      ar = data_re[index];
      ai = data_im[index];
      wr = twiddle_cos[position];
      wi = inverse ? twiddle_sin[position] : -twiddle_sin[position];
      data_re[index] = sat16(rnd(ar * wr - ai * wi, 15));
      data_im[index] = sat16(rnd(ar * wi + ai * wr, 15));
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
        data_re[n] = int'(frame[n].re) <<< norm;
        data_im[n] = int'(frame[n].im) <<< norm;
      end

      // stages
      shifts = 0;
      for (int s = 1; s <= FftStages; s++) begin
        int half;
        int shift;
        shift = int'(sched[s-1]);
        shifts += shift;
        half = FftPoints >> s;
        for (int base = 0; base < FftPoints; base += 2 * half) begin
          for (int p = base; p < base + half; p++) begin
            longint sum_re;
            longint sum_im;
            longint diff_re;
            longint diff_im;
            sum_re = longint'(data_re[p]) + data_re[p+half];
            sum_im = longint'(data_im[p]) + data_im[p+half];
            diff_re = longint'(data_re[p]) - data_re[p+half];
            diff_im = longint'(data_im[p]) - data_im[p+half];
            data_re[p] = sat16(rnd(sum_re, shift));
            data_im[p] = sat16(rnd(sum_im, shift));
            data_re[p+half] = sat16(rnd(diff_re, shift));
            data_im[p+half] = sat16(rnd(diff_im, shift));
          end
        end
        if (s == FftStages) break;

        for (int n = 0; n < FftPoints; n++) begin
          case (action[s][n])
            RotateElement: rotate_quarter(n, inverse);
            MultiplyElement: multiply(n, angle[s][n], inverse);
            default: ;
          endcase
        end
      end

      for (int k = 0; k < FftPoints; k++) begin
        outputs[k].re = fft_data_t'(data_re[reversed[k]]);
        outputs[k].im = fft_data_t'(data_im[reversed[k]]);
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
