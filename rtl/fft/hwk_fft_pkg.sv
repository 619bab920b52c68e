package hwk_fft_pkg;

  import hwk_pkg::*;

  // frame tracking
  localparam int unsigned FrameIdW = 3;
  localparam int unsigned FrameIds = 2 ** FrameIdW;
  localparam int unsigned NormW = 4;
  localparam int unsigned ShiftCountW = 4;

  typedef logic [FrameIdW-1:0] frame_id_t;
  typedef logic [FftWordW-1:0] word_index_t;
  typedef logic [NormW-1:0] norm_t;
  typedef logic [ShiftCountW-1:0] shift_count_t;

  typedef struct packed {
    frame_id_t  id;
    logic       inverse;
    fft_sched_t shift;
  } frame_ctl_t;

  // record writes from the input part to the output part
  typedef struct packed {
    logic      valid;
    frame_id_t id;
    fft_meta_t meta;
  } meta_record_t;

  typedef struct packed {
    logic      valid;
    frame_id_t id;
    fft_exp_t  exponent;
  } exp_record_t;

  // clipping seen by one stage, for the frame at its output
  typedef struct packed {
    logic      hit;
    frame_id_t id;
  } sat_report_t;

  // pipeline timing
  localparam int unsigned FftPairs = (FftStages - 1) / 2;
  localparam int unsigned InBufLatency = FftWords + 3;
  localparam int unsigned ReorderLatency = FftWords + 2;

  // commutator delay in words
  function automatic int unsigned stage_delay(int unsigned stage);
    if (stage == 1) begin
      return 0;
    end
    if (stage == FftStages - 1) begin
      return 0;
    end
    if (stage == FftStages) begin
      return 1;
    end
    return 1 << (FftStages - 1 - stage);
  endfunction

  function automatic int unsigned stage_latency(int unsigned stage);
    if (stage == FftStages - 1) begin
      return 7;
    end
    if (stage == FftStages) begin
      return stage_delay(stage) + 1;
    end
    if (stage % 2 == 0) begin
      return 2 * stage_delay(stage) + 10;
    end
    return stage_delay(stage) + 2;
  endfunction

  function automatic int unsigned stages_latency();
    int unsigned total;
    total = 0;
    for (int unsigned s = 1; s <= FftStages; s++) begin
      total += stage_latency(s);
    end
    return total;
  endfunction

  // The input port, the input buffer, the input registers of the four pairs
  // and the output part, the stages, the reorder buffer and the output register
  // leave this much of the four frame times to the pad line.
  localparam int unsigned PartInputLatency = FftPairs;
  localparam int unsigned PadDelay =
      FftLatency - 2 - InBufLatency - PartInputLatency - stages_latency() - ReorderLatency;

  // arithmetic
  localparam int unsigned WideW = 34;
  localparam int unsigned MagW = FftDataW - 1;

  typedef logic signed [WideW-1:0] wide_t;
  typedef logic [MagW-1:0] mag_t;

  localparam wide_t DataMax = wide_t'(32767);
  localparam wide_t DataMin = -wide_t'(32768);

  // between the two stages of a pair, one fraction bit
  localparam int unsigned GuardW = FftDataW + 1;

  typedef logic signed [GuardW-1:0] guard_data_t;

  typedef struct packed {
    guard_data_t re;
    guard_data_t im;
  } guard_cplx_t;

  typedef guard_cplx_t [FftLanes-1:0] guard_word_t;

  localparam wide_t GuardMax = wide_t'(65535);
  localparam wide_t GuardMin = -wide_t'(65536);

  // from stage 10 to stage 11, two fraction bits
  localparam int unsigned QuarterDataW = FftDataW + 2;

  typedef logic signed [QuarterDataW-1:0] quarter_data_t;

  typedef struct packed {
    quarter_data_t re;
    quarter_data_t im;
  } quarter_cplx_t;

  typedef quarter_cplx_t [FftLanes-1:0] quarter_word_t;

  localparam wide_t QuarterMax = wide_t'(131071);
  localparam wide_t QuarterMin = -wide_t'(131072);

  // twiddles, index m of exp(-j 2 pi m / 2048)
  localparam int unsigned TwiddleIndexW = 11;
  localparam int unsigned TwiddleAddrW = 9;
  localparam int unsigned TwiddleMagW = 15;
  localparam int unsigned OctantSize = 256;
  localparam int unsigned QuadrantSize = 512;

  typedef logic [TwiddleIndexW-1:0] twiddle_index_t;
  typedef logic [TwiddleAddrW-1:0] twiddle_addr_t;
  typedef logic [TwiddleMagW-1:0] twiddle_mag_t;

  typedef enum logic [1:0] {
    TwiddleOne,
    TwiddleQuarter,
    TwiddleGeneral
  } twiddle_mode_t;

  function automatic fft_data_t clip16(wide_t value);
    if (value > DataMax) begin
      return fft_data_t'(DataMax);
    end
    if (value < DataMin) begin
      return fft_data_t'(DataMin);
    end
    return fft_data_t'(value);
  endfunction

  function automatic logic clips16(wide_t value);
    return (value > DataMax) || (value < DataMin);
  endfunction

  function automatic guard_data_t clip17(wide_t value);
    if (value > GuardMax) begin
      return guard_data_t'(GuardMax);
    end
    if (value < GuardMin) begin
      return guard_data_t'(GuardMin);
    end
    return guard_data_t'(value);
  endfunction

  function automatic logic clips17(wide_t value);
    return (value > GuardMax) || (value < GuardMin);
  endfunction

  function automatic quarter_data_t clip18(wide_t value);
    if (value > QuarterMax) begin
      return quarter_data_t'(QuarterMax);
    end
    if (value < QuarterMin) begin
      return quarter_data_t'(QuarterMin);
    end
    return quarter_data_t'(value);
  endfunction

  function automatic logic clips18(wide_t value);
    return (value > QuarterMax) || (value < QuarterMin);
  endfunction

  // round to nearest, ties to even
  function automatic wide_t round_even(wide_t value, int unsigned shift);
    wide_t bias;
    if (shift == 0) begin
      return value;
    end
    bias = (wide_t'(1) <<< (shift - 1)) - wide_t'(1) + wide_t'(value[shift]);
    return (value + bias) >>> shift;
  endfunction

  // exact rotation by -j (forward) or +j (inverse)
  function automatic fft_cplx_t rotate(fft_cplx_t value, logic inverse);
    fft_cplx_t rotated;
    if (inverse) begin
      rotated.re = clip16(-wide_t'(value.im));
      rotated.im = value.re;
    end else begin
      rotated.re = value.im;
      rotated.im = clip16(-wide_t'(value.re));
    end
    return rotated;
  endfunction

  function automatic logic rotate_clips(fft_cplx_t value, logic inverse);
    return inverse ? (value.im == fft_data_t'(DataMin)) : (value.re == fft_data_t'(DataMin));
  endfunction

  function automatic guard_cplx_t rotate_guard(guard_cplx_t value, logic inverse);
    guard_cplx_t rotated;
    if (inverse) begin
      rotated.re = clip17(-wide_t'(value.im));
      rotated.im = value.re;
    end else begin
      rotated.re = value.im;
      rotated.im = clip17(-wide_t'(value.re));
    end
    return rotated;
  endfunction

  function automatic logic rotate_guard_clips(guard_cplx_t value, logic inverse);
    return inverse ? (value.im == guard_data_t'(GuardMin)) : (value.re == guard_data_t'(GuardMin));
  endfunction

  function automatic quarter_cplx_t rotate_quarter(quarter_cplx_t value, logic inverse);
    quarter_cplx_t rotated;
    if (inverse) begin
      rotated.re = clip18(-wide_t'(value.im));
      rotated.im = value.re;
    end else begin
      rotated.re = value.im;
      rotated.im = clip18(-wide_t'(value.re));
    end
    return rotated;
  endfunction

  function automatic logic rotate_quarter_clips(quarter_cplx_t value, logic inverse);
    return inverse ? (value.im == quarter_data_t'(QuarterMin))
        : (value.re == quarter_data_t'(QuarterMin));
  endfunction

  // bits below the sign that differ from it, for the clrsb minimum
  function automatic mag_t magnitude(fft_data_t value);
    return value[MagW-1:0] ^ {MagW{value[FftDataW-1]}};
  endfunction

  function automatic norm_t leading_zeros(mag_t value);
    norm_t count;
    count = norm_t'(MagW);
    for (int i = 0; i < MagW; i++) begin
      if (value[i]) begin
        count = norm_t'(MagW - 1 - i);
      end
    end
    return count;
  endfunction

endpackage
