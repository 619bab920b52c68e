module tb_fft_smoke;

  import hwk_pkg::*;

  localparam int unsigned N = FftPoints;
  localparam int unsigned MaxFrames = 64;
  localparam real Pi = 3.14159265358979323846;

  typedef struct {
    int          re[N];
    int          im[N];
    logic        inverse;
    logic [15:0] tag;
    fft_sched_t  sched;
    int unsigned gap;
    string       name;
  } frame_t;

  typedef struct {
    int          re[N];
    int          im[N];
    int          exponent;
    logic        sat;
    logic        inverse;
    logic [15:0] tag;
    longint      start;
    string       name;
  } result_t;

  logic       clk;
  logic       rst_n = 1'b1;
  fft_sched_t sched_fwd;
  fft_sched_t sched_inv;
  logic       in_valid;
  fft_meta_t  in_meta;
  fft_word_t  in_data;
  logic       out_valid;
  logic       out_first;
  fft_meta_t  out_meta;
  fft_exp_t   out_exp;
  logic       out_sat;
  fft_word_t  out_data;

  hwk_fft_top u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .sched_fwd_i(sched_fwd),
      .sched_inv_i(sched_inv),
      .in_valid_i (in_valid),
      .in_meta_i  (in_meta),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_first_o(out_first),
      .out_meta_o (out_meta),
      .out_exp_o  (out_exp),
      .out_sat_o  (out_sat),
      .out_data_o (out_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int unsigned seed;
  string       test;
  longint      cycle;
  int          errors;
  int          frames_checked;
  frame_t      frames         [$];
  result_t     expected       [$];
  bit          valid_history  [longint];
  longint      starts         [$];
  int          in_word;
  bit          sat_seen;
  bit          inverse_seen;

  // Reference arithmetic, in place and stage by stage. Values are held in
  // quarter units, so that the first stage of a pair keeps its fraction bit,
  // stage 10 keeps two and the second stage keeps two up to its products.
  function automatic longint rne(longint value, int shift);
    longint bias;
    if (shift == 0) return value;
    bias = (64'sd1 <<< (shift - 1)) - 1 + ((value >>> shift) & 1);
    return (value + bias) >>> shift;
  endfunction

  function automatic int fraction_bits(int stage);
    if (stage == 10) return 2;
    return (stage % 2 == 1 && stage != 11) ? 1 : 0;
  endfunction

  function automatic int kept_bits(int stage);
    return (stage % 2 == 0 && stage < 10) ? 2 : fraction_bits(stage);
  endfunction

  function automatic int saturate(longint value, int fraction, ref bit sat);
    longint high;
    high = 131072 - (64'sd1 <<< (2 - fraction));
    if (value > high) begin
      sat = 1'b1;
      return int'(high);
    end
    if (value < -131072) begin
      sat = 1'b1;
      return -131072;
    end
    return int'(value);
  endfunction

  function automatic int quantize(longint value, int shift, int fraction, ref bit sat);
    return saturate(rne(value, shift + 2 - fraction) <<< (2 - fraction), fraction, sat);
  endfunction

  function automatic int limit(int value);
    if (value > 32767) return 32767;
    if (value < -32767) return -32767;
    return value;
  endfunction

  function automatic int clrsb(int value);
    logic [15:0] bits;
    int count;
    bits  = 16'(value);
    count = 0;
    for (int i = 14; i >= 0; i--) begin
      if (bits[i] != bits[15]) break;
      count++;
    end
    return count;
  endfunction

  // -j or +j, clipped to the stage's output format
  function automatic void rotate(ref int re, ref int im, input logic inverse, input int fraction,
                                 ref bit sat);
    int r;
    int i;
    r = re;
    i = im;
    if (inverse) begin
      re = saturate(-longint'(i), fraction, sat);
      im = r;
    end else begin
      re = i;
      im = saturate(-longint'(r), fraction, sat);
    end
  endfunction

  function automatic void reference(input frame_t frame, output result_t result);
    int a_re[N];
    int a_im[N];
    int m;
    int shifts;
    bit sat;
    m = 15;
    sat = 1'b0;
    shifts = 0;
    for (int n = 0; n < N; n++) begin
      if (clrsb(frame.re[n]) < m) m = clrsb(frame.re[n]);
      if (clrsb(frame.im[n]) < m) m = clrsb(frame.im[n]);
    end
    for (int n = 0; n < N; n++) begin
      a_re[n] = 4 * frame.re[n] * (1 << m);
      a_im[n] = 4 * frame.im[n] * (1 << m);
    end
    for (int s = 1; s <= 11; s++) begin
      int h;
      int k;
      int len;
      h = N >> s;
      k = int'(frame.sched[s-1]);
      shifts += k;
      for (int p = 0; p < N; p++) begin
        if ((p & h) == 0) begin
          longint ur, ui, vr, vi;
          ur = longint'(a_re[p]) + a_re[p+h];
          ui = longint'(a_im[p]) + a_im[p+h];
          vr = longint'(a_re[p]) - a_re[p+h];
          vi = longint'(a_im[p]) - a_im[p+h];
          a_re[p]   = quantize(ur, k, kept_bits(s), sat);
          a_im[p]   = quantize(ui, k, kept_bits(s), sat);
          a_re[p+h] = quantize(vr, k, kept_bits(s), sat);
          a_im[p+h] = quantize(vi, k, kept_bits(s), sat);
        end
      end
      if (s % 2 == 1 && s != 11) begin
        len = N >> (s - 1);
        for (int n = 0; n < N; n++) begin
          int off;
          off = n % len;
          if (off / (len / 2) == 1 && (off / (len / 4)) % 2 == 1) begin
            rotate(a_re[n], a_im[n], frame.inverse, fraction_bits(s), sat);
          end
        end
      end
      if (s % 2 == 0) begin
        len = N >> (s - 2);
        for (int n = 0; n < N; n++) begin
          int off, k1, k2, n3, e, c, si, wr, wi;
          longint pr, pi;
          off = n % len;
          k1  = off / (len / 2);
          k2  = (off / (len / 4)) % 2;
          n3  = off % (len / 4);
          e   = n3 * (k1 + 2 * k2);
          if (e == 0 || e == len / 4) begin
            a_re[n] = quantize(a_re[n], 0, fraction_bits(s), sat);
            a_im[n] = quantize(a_im[n], 0, fraction_bits(s), sat);
          end
          if (e == 0) continue;
          if (e == len / 4) begin
            rotate(a_re[n], a_im[n], frame.inverse, fraction_bits(s), sat);
            continue;
          end
          c = limit(int'(32768.0 * $cos(2.0 * Pi * e / len)));
          si = limit(int'(32768.0 * $sin(2.0 * Pi * e / len)));
          wr = c;
          wi = frame.inverse ? si : -si;
          pr = longint'(a_re[n]) * wr - longint'(a_im[n]) * wi;
          pi = longint'(a_re[n]) * wi + longint'(a_im[n]) * wr;
          a_re[n] = quantize(pr, 15, fraction_bits(s), sat);
          a_im[n] = quantize(pi, 15, fraction_bits(s), sat);
        end
      end
    end
    for (int bin = 0; bin < N; bin++) begin
      int src;
      src = 0;
      for (int b = 0; b < 11; b++) begin
        if ((bin >> b) & 1) src |= 1 << (10 - b);
      end
      result.re[bin] = a_re[src] / 4;
      result.im[bin] = a_im[src] / 4;
    end
    result.exponent = shifts - m;
    result.sat      = sat;
    result.inverse  = frame.inverse;
    result.tag      = frame.tag;
    result.name     = frame.name;
  endfunction

  // stimulus frames
  function automatic int clamp16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic int random_value(int amplitude);
    return int'($urandom_range(2 * amplitude, 0)) - amplitude;
  endfunction

  function automatic frame_t make_frame(string kind, logic inverse, int amplitude,
                                        fft_sched_t sched, int unsigned gap);
    frame_t frame;
    int bin;
    frame.name    = kind;
    frame.inverse = inverse;
    frame.tag     = 16'($urandom);
    frame.sched   = sched;
    frame.gap     = gap;
    bin           = int'($urandom_range(N - 1, 0));
    for (int n = 0; n < N; n++) begin
      case (kind)
        "impulse": begin
          frame.re[n] = (n == 5) ? amplitude : 0;
          frame.im[n] = (n == 5) ? -amplitude / 2 : 0;
        end
        "dc": begin
          frame.re[n] = amplitude;
          frame.im[n] = -amplitude / 3;
        end
        "tone": begin
          frame.re[n] = clamp16(int'(amplitude * $cos(2.0 * Pi * bin * n / N)));
          frame.im[n] = clamp16(int'(amplitude * $sin(2.0 * Pi * bin * n / N)));
        end
        "zero": begin
          frame.re[n] = 0;
          frame.im[n] = 0;
        end
        default: begin
          frame.re[n] = clamp16(random_value(amplitude));
          frame.im[n] = clamp16(random_value(amplitude));
        end
      endcase
    end
    return frame;
  endfunction

  function automatic fft_sched_t random_sched();
    fft_sched_t sched;
    sched = fft_sched_t'($urandom);
    return sched;
  endfunction

  task automatic build_frames();
    if (test == "basic") begin
      frames.push_back(make_frame("impulse", 1'b0, 20000, 11'h7ff, 3));
      frames.push_back(make_frame("impulse", 1'b1, 300, 11'h000, 0));
      frames.push_back(make_frame("dc", 1'b0, 9000, 11'h7ff, 0));
      frames.push_back(make_frame("dc", 1'b1, 12000, 11'h5ff, 17));
      frames.push_back(make_frame("tone", 1'b0, 16000, 11'h7ff, 1));
      frames.push_back(make_frame("tone", 1'b1, 700, 11'h3ff, 0));
      frames.push_back(make_frame("random", 1'b0, 32768, 11'h7ff, 0));
      frames.push_back(make_frame("random", 1'b1, 5000, 11'h555, 0));
      frames.push_back(make_frame("random", 1'b0, 32768, 11'h000, 40));
      frames.push_back(make_frame("zero", 1'b1, 0, 11'h7ff, 0));
      frames.push_back(make_frame("random", 1'b1, 32768, 11'h7fe, 600));
      frames.push_back(make_frame("random", 1'b0, 100, 11'h6db, 0));
    end else begin
      for (int f = 0; f < 16; f++) begin
        int unsigned gap;
        int amplitude;
        gap = ($urandom_range(3, 0) == 0) ? $urandom_range(700, 1) : 0;
        amplitude = 1 << $urandom_range(15, 3);
        frames.push_back(
            make_frame(
            f % 5 == 0 ? "tone" : "random", 1'(f % 2), amplitude, random_sched() | 11'h7f0, gap));
      end
    end
  endtask

  // drive frames, schedules change mid-frame to show they are sampled at word 0
  task automatic drive();
    foreach (frames[f]) begin
      result_t result;
      repeat (frames[f].gap) begin
        in_valid <= 1'b0;
        in_data  <= fft_word_t'({$urandom, $urandom, $urandom, $urandom});
        @(posedge clk);
      end
      reference(frames[f], result);
      expected.push_back(result);
      for (int w = 0; w < FftWords; w++) begin
        in_valid <= 1'b1;
        if (w == 0) begin
          in_meta.inverse <= frames[f].inverse;
          in_meta.tag     <= frames[f].tag;
          if (frames[f].inverse) begin
            sched_inv <= frames[f].sched;
            sched_fwd <= random_sched();
          end else begin
            sched_fwd <= frames[f].sched;
            sched_inv <= random_sched();
          end
        end else begin
          in_meta   <= fft_meta_t'($urandom);
          sched_fwd <= random_sched();
          sched_inv <= random_sched();
        end
        for (int l = 0; l < FftLanes; l++) begin
          in_data[l].re <= fft_data_t'(frames[f].re[4*w+l]);
          in_data[l].im <= fft_data_t'(frames[f].im[4*w+l]);
        end
        @(posedge clk);
      end
    end
    in_valid <= 1'b0;
  endtask

  // check every output word, the frame fields and the latency
  int      out_word;
  result_t current;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      valid_history[cycle] = in_valid;
      if (in_valid) begin
        if (in_word == 0) starts.push_back(cycle);
        in_word = (in_word + 1) % FftWords;
      end
      if (cycle >= FftLatency) begin
        bit want;
        want = valid_history.exists(cycle - FftLatency) ? valid_history[cycle-FftLatency] : 1'b0;
        if (out_valid !== want) begin
          $display("TEST FAILED out_valid %b at cycle %0d, expected %b", out_valid, cycle, want);
          errors++;
        end
      end
      if (out_valid && out_first) begin
        if (expected.size() == 0) begin
          $display("TEST FAILED unexpected frame at cycle %0d", cycle);
          errors++;
        end else begin
          current       = expected.pop_front();
          current.start = starts.pop_front();
          out_word      = 0;
          if (cycle != current.start + FftLatency) begin
            $display("TEST FAILED frame %0d (%s) first word at cycle %0d, expected %0d",
                     frames_checked, current.name, cycle, current.start + FftLatency);
            errors++;
          end
        end
      end
      if (out_valid) begin
        if (out_word == 0 && !out_first) begin
          $display("TEST FAILED word without out_first at cycle %0d", cycle);
          errors++;
        end
        if (out_meta.inverse !== current.inverse || out_meta.tag !== current.tag ||
            int'(out_exp) != current.exponent || out_sat !== current.sat) begin
          if (errors < 20) begin
            $display(
                "TEST FAILED frame %0d (%s) word %0d fields inv %b tag %h exp %0d sat %b, expected %b %h %0d %b",
                frames_checked, current.name, out_word, out_meta.inverse, out_meta.tag, out_exp,
                out_sat, current.inverse, current.tag, current.exponent, current.sat);
          end
          errors++;
        end
        for (int l = 0; l < FftLanes; l++) begin
          int bin;
          bin = 4 * out_word + l;
          if (int'(out_data[l].re) != current.re[bin] || int'(out_data[l].im) != current.im[bin]) begin
            if (errors < 20) begin
              $display("TEST FAILED frame %0d (%s) bin %0d got (%0d, %0d), expected (%0d, %0d)",
                       frames_checked, current.name, bin, out_data[l].re, out_data[l].im,
                       current.re[bin], current.im[bin]);
            end
            errors++;
          end
        end
        if (out_word == FftWords - 1) begin
          frames_checked++;
          sat_seen |= current.sat;
          inverse_seen |= current.inverse;
        end
        out_word++;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    void'($urandom(seed));
    errors         = 0;
    frames_checked = 0;
    cycle          = 0;
    in_word        = 0;
    sat_seen       = 1'b0;
    inverse_seen   = 1'b0;
    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n          = 1'b0;
    in_valid       = 1'b0;
    in_meta        = '0;
    in_data        = '0;
    sched_fwd      = '0;
    sched_inv      = '0;
    build_frames();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    drive();
    repeat (FftLatency + FftWords + 10) @(posedge clk);
    if (frames_checked != frames.size()) begin
      $display("TEST FAILED %0d of %0d frames came out", frames_checked, frames.size());
      errors++;
    end
    if (test == "basic" && !sat_seen) begin
      $display("TEST FAILED no frame saturated");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED %0d frames", frames_checked);
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

endmodule
