module tb_acq_smoke #(
    parameter bit UseEngine = 1'b0
);

  import hwk_pkg::*;
  import hwk_model_code_pkg::*;

  localparam int unsigned MaxCycles = 4_000_000;
  localparam int unsigned N = FftPoints;
  localparam int unsigned Headroom = 6;
  localparam longint Two32 = 64'h1_0000_0000;
  localparam real Pi = 3.14159265358979323846;
  localparam logic [10:0] SchedFwd = 11'b01010101011;
  localparam logic [10:0] SchedInv = 11'b11110101010;
  localparam int ShiftReset = 16;

  logic clk;
  logic rst_n = 1'b1;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // dut
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  reg_req_t snap_reg_req;
  reg_rsp_t snap_reg_rsp;
  snap_status_t [1:0] snap_status;
  logic [1:0] search_busy;
  logic snap_rd_valid;
  snap_rd_req_t snap_rd_req;
  logic snap_data_valid;
  snap_word_t snap_rd_data;
  fft_sched_t sched_fwd;
  fft_sched_t sched_inv;
  logic fft_in_valid;
  fft_meta_t fft_in_meta;
  fft_word_t fft_in_data;
  logic fft_out_valid;
  logic fft_out_first;
  fft_meta_t fft_out_meta;
  fft_exp_t fft_out_exp;
  logic fft_out_sat;
  fft_word_t fft_out_data;
  logic rec_valid;
  record_t rec;
  logic irq_done;
  logic latch_valid;
  latch_t latch;
  logic snap_release;
  lfsr_state_t lfsr_poly;
  carr_rate_t l1_if_rate;
  logic fields_valid;
  epoch_fields_t fields;

  hwk_acq_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .snap_reg_req_o (snap_reg_req),
      .snap_reg_rsp_i (snap_reg_rsp),
      .snap_status_i  (snap_status),
      .search_busy_o  (search_busy),
      .snap_rd_valid_o(snap_rd_valid),
      .snap_rd_req_o  (snap_rd_req),
      .snap_data_valid_i(snap_data_valid),
      .snap_rd_data_i (snap_rd_data),
      .fft_sched_fwd_o(sched_fwd),
      .fft_sched_inv_o(sched_inv),
      .fft_in_valid_o (fft_in_valid),
      .fft_in_meta_o  (fft_in_meta),
      .fft_in_data_o  (fft_in_data),
      .fft_out_valid_i(fft_out_valid),
      .fft_out_first_i(fft_out_first),
      .fft_out_meta_i (fft_out_meta),
      .fft_out_exp_i  (fft_out_exp),
      .fft_out_sat_i  (fft_out_sat),
      .fft_out_data_i (fft_out_data),
      .rec_valid_o    (rec_valid),
      .rec_o          (rec),
      .irq_done_o     (irq_done),
      .latch_valid_i  (latch_valid),
      .latch_i        (latch),
      .snap_release_i (snap_release),
      .lfsr_poly_i    (lfsr_poly),
      .l1_if_rate_i   (l1_if_rate),
      .fields_valid_i (fields_valid),
      .fields_i       (fields)
  );

  // run settings
  string test;
  int unsigned seed;
  int unsigned errors;
  longint cycle;

  typedef int frame_t[N];

  // code tables from the model
  bit ca_code[38][1023];

  function automatic void build_ca();
    for (int prn = 1; prn <= 37; prn++) ca_chips(prn, ca_code[prn]);
  endfunction

  // twiddle and carrier tables
  int tw_cos[N];
  int tw_sin[N];
  int carrier_cos[256];
  int carrier_sin[256];

  function automatic int round_real(real value);
    return int'($floor(value + 0.5));
  endfunction

  function automatic int twiddle_limit(int value);
    if (value > 32767) return 32767;
    if (value < -32767) return -32767;
    return value;
  endfunction

  function automatic void build_tables();
    for (int k = 0; k < N; k++) begin
      tw_cos[k] = twiddle_limit(round_real(32768.0 * $cos(2.0 * Pi * k / N)));
      tw_sin[k] = twiddle_limit(round_real(32768.0 * $sin(2.0 * Pi * k / N)));
    end
    for (int k = 0; k < 256; k++) begin
      carrier_cos[k] = round_real(127.0 * $cos(2.0 * Pi * k / 256.0));
      carrier_sin[k] = round_real(127.0 * $sin(2.0 * Pi * k / 256.0));
    end
  endfunction

  // fft model of the engine's arithmetic
  bit model_sat;

  function automatic longint rnd(longint value, int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint round_even(longint value, int shift);
    longint quotient;
    longint remainder;
    if (shift == 0) return value;
    quotient  = value >>> shift;
    remainder = value - (quotient <<< shift);
    if (remainder > (longint'(1) <<< (shift - 1))) quotient++;
    if (remainder == (longint'(1) <<< (shift - 1)) && quotient[0]) quotient++;
    return quotient;
  endfunction

  function automatic longint sat16(longint value);
    if (value > 32767) begin
      model_sat = 1'b1;
      return 32767;
    end
    if (value < -32768) begin
      model_sat = 1'b1;
      return -32768;
    end
    return value;
  endfunction

  // fft values in quarter units, clipped to 16 bits and the stage's fraction bits
  function automatic longint sat_quarter(longint value, int fraction);
    longint high;
    high = 131072 - (longint'(1) <<< (2 - fraction));
    if (value > high) begin
      model_sat = 1'b1;
      return high;
    end
    if (value < -131072) begin
      model_sat = 1'b1;
      return -131072;
    end
    return value;
  endfunction

  function automatic longint fft_round(longint value, int shift, int fraction);
    return sat_quarter(round_even(value, shift + 2 - fraction) <<< (2 - fraction), fraction);
  endfunction

  function automatic int clrsb16(int value);
    logic [15:0] bits;
    int count;
    bits  = 16'(value);
    count = 0;
    for (int b = 14; b >= 0; b--) begin
      if (bits[b] != bits[15]) break;
      count++;
    end
    return count;
  endfunction

  function automatic int bitrev11(int value);
    int result = 0;
    for (int b = 0; b < 11; b++) begin
      if (value[b]) result |= 1 << (10 - b);
    end
    return result;
  endfunction

  function automatic void rotate_j(input longint r, input longint i, input bit inverse,
                                   input int fraction, output longint re, output longint im);
    if (!inverse) begin
      re = i;
      im = sat_quarter(-r, fraction);
    end else begin
      re = sat_quarter(-i, fraction);
      im = r;
    end
  endfunction

  function automatic void model_fft(input frame_t xr, input frame_t xi, input bit inverse,
                                    input logic [10:0] sched, output frame_t yr, output frame_t yi,
                                    output int exponent, output bit sat);
    longint ar[N];
    longint ai[N];
    int norm;
    int shifts;
    model_sat = 1'b0;
    norm = 15;
    for (int n = 0; n < N; n++) begin
      if (clrsb16(xr[n]) < norm) norm = clrsb16(xr[n]);
      if (clrsb16(xi[n]) < norm) norm = clrsb16(xi[n]);
    end
    for (int n = 0; n < N; n++) begin
      ar[n] = longint'(xr[n]) <<< (norm + 2);
      ai[n] = longint'(xi[n]) <<< (norm + 2);
    end
    shifts = 0;
    for (int s = 1; s <= 11; s++) begin
      int h = N >> s;
      int k = sched[s-1];
      int fraction = s == 10 ? 2 : (s < 11 && (s % 2) == 1 ? 1 : 0);
      int kept = (s < 10 && (s % 2) == 0) ? 2 : fraction;
      shifts += k;
      for (int p = 0; p < N; p++) begin
        if ((p & h) == 0) begin
          longint ur = ar[p] + ar[p+h];
          longint ui = ai[p] + ai[p+h];
          longint vr = ar[p] - ar[p+h];
          longint vi = ai[p] - ai[p+h];
          ar[p]   = fft_round(ur, k, kept);
          ai[p]   = fft_round(ui, k, kept);
          ar[p+h] = fft_round(vr, k, kept);
          ai[p+h] = fft_round(vi, k, kept);
        end
      end
      if (s < 11 && (s % 2) == 1) begin
        int block = N >> (s - 1);
        for (int p = 0; p < N; p++) begin
          if ((p % block) >= 3 * block / 4) rotate_j(ar[p], ai[p], inverse, fraction, ar[p], ai[p]);
        end
      end else if (s < 11) begin
        int block = N >> (s - 2);
        for (int p = 0; p < N; p++) begin
          int offset = p % block;
          int k1 = offset / (block / 2);
          int k2 = (offset % (block / 2)) / (block / 4);
          int n3 = offset % (block / 4);
          int e = n3 * (k1 + 2 * k2);
          if (e == 0 || e == block / 4) begin
            ar[p] = fft_round(ar[p], 0, fraction);
            ai[p] = fft_round(ai[p], 0, fraction);
          end
          if (e == block / 4) begin
            rotate_j(ar[p], ai[p], inverse, fraction, ar[p], ai[p]);
          end else if (e != 0) begin
            longint wr = tw_cos[e*(N/block)];
            longint wi = inverse ? tw_sin[e*(N/block)] : -tw_sin[e*(N/block)];
            longint re = ar[p] * wr - ai[p] * wi;
            longint im = ar[p] * wi + ai[p] * wr;
            ar[p] = fft_round(re, 15, fraction);
            ai[p] = fft_round(im, 15, fraction);
          end
        end
      end
    end
    for (int k = 0; k < N; k++) begin
      yr[k] = int'(ar[bitrev11(k)] >>> 2);
      yi[k] = int'(ai[bitrev11(k)] >>> 2);
    end
    exponent = shifts - norm;
    sat = model_sat;
  endfunction

  if (UseEngine) begin : g_engine
    hwk_fft_top u_fft (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .sched_fwd_i(sched_fwd),
        .sched_inv_i(sched_inv),
        .in_valid_i (fft_in_valid),
        .in_meta_i  (fft_in_meta),
        .in_data_i  (fft_in_data),
        .out_valid_o(fft_out_valid),
        .out_first_o(fft_out_first),
        .out_meta_o (fft_out_meta),
        .out_exp_o  (fft_out_exp),
        .out_sat_o  (fft_out_sat),
        .out_data_o (fft_out_data)
    );
  end else begin : g_model
    // the fft engine stand-in: 2048 cycles from word 0 in to word 0 out
    typedef struct {
      longint    start;
      fft_meta_t meta;
      int        exponent;
      bit        sat;
      frame_t    re;
      frame_t    im;
    } out_frame_t;

    out_frame_t out_queue[$];
    frame_t in_re;
    frame_t in_im;
    int in_word;
    longint in_start;
    fft_meta_t in_meta;
    logic [10:0] in_sched_fwd;
    logic [10:0] in_sched_inv;

    always @(posedge clk) begin
      if (!rst_n) begin
        in_word <= 0;
        out_queue.delete();
      end else if (fft_in_valid) begin
        if (in_word == 0) begin
          in_start <= cycle;
          in_meta <= fft_in_meta;
          in_sched_fwd <= sched_fwd;
          in_sched_inv <= sched_inv;
        end
        for (int l = 0; l < 4; l++) begin
          in_re[4*in_word+l] = fft_in_data[l].re;
          in_im[4*in_word+l] = fft_in_data[l].im;
        end
        if (in_word == FftWords - 1) begin
          out_frame_t frame;
          fft_meta_t  meta;
          meta = (in_word == 0) ? fft_in_meta : in_meta;
          frame.start = in_start;
          frame.meta = meta;
          model_fft(in_re, in_im, meta.inverse, meta.inverse ? in_sched_inv : in_sched_fwd,
                    frame.re, frame.im, frame.exponent, frame.sat);
          out_queue.push_back(frame);
          in_word <= 0;
        end else begin
          in_word <= in_word + 1;
        end
      end else if (in_word != 0) begin
        $display("TEST FAILED: fft input idles inside a frame at cycle %0d", cycle);
        errors++;
        in_word <= 0;
      end
    end

    always @(posedge clk) begin
      fft_out_valid <= 1'b0;
      fft_out_first <= 1'b0;
      if (rst_n && out_queue.size() > 0) begin
        longint word;
        word = cycle + 1 - out_queue[0].start - FftLatency;
        if (word >= 0 && word < FftWords) begin
          fft_out_valid <= 1'b1;
          fft_out_first <= (word == 0);
          fft_out_meta  <= out_queue[0].meta;
          fft_out_exp   <= fft_exp_t'(out_queue[0].exponent);
          fft_out_sat   <= out_queue[0].sat;
          for (int l = 0; l < 4; l++) begin
            fft_out_data[l].re <= fft_data_t'(out_queue[0].re[4*word+l]);
            fft_out_data[l].im <= fft_data_t'(out_queue[0].im[4*word+l]);
          end
          if (word == FftWords - 1) void'(out_queue.pop_front());
        end
      end
    end
  end

  // snapshot store stand-in
  // +read_delay adds registers on the returned data and valid, as layout might
  localparam int unsigned MaxReadDelay = 2;

  int unsigned read_delay;
  snap_word_t snap_mem[2][SnapWords];
  snap_word_t snap_pipe[SnapReadLatency+MaxReadDelay];
  logic snap_valid_pipe[SnapReadLatency+MaxReadDelay];

  initial begin
    if (!$value$plusargs("read_delay=%d", read_delay)) read_delay = 0;
    if (read_delay > MaxReadDelay) $fatal(1, "read_delay above %0d", MaxReadDelay);
  end

  always_ff @(posedge clk) begin
    snap_pipe[0] <= snap_rd_valid ? snap_mem[snap_rd_req.band][snap_rd_req.addr] : 'x;
    snap_valid_pipe[0] <= rst_n && snap_rd_valid;
    for (int unsigned k = 1; k < SnapReadLatency + MaxReadDelay; k++) begin
      snap_pipe[k] <= snap_pipe[k-1];
      snap_valid_pipe[k] <= rst_n && snap_valid_pipe[k-1];
    end
  end

  assign snap_rd_data = snap_pipe[SnapReadLatency-1+read_delay];
  assign snap_data_valid = snap_valid_pipe[SnapReadLatency-1+read_delay];

  // decimator registers answer with their own address
  always_ff @(posedge clk) begin
    snap_reg_rsp <= '0;
    if (snap_reg_req.valid) begin
      snap_reg_rsp <= '{ready: 1'b1, error: 1'b0, rdata: {16'hC0DE, snap_reg_req.addr}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // register access
  task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic error, output logic [31:0] rdata);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: 4'hF};
    @(posedge clk);
    reg_req.valid <= 1'b0;
    while (!reg_rsp.ready) @(posedge clk);
    error = reg_rsp.error;
    rdata = reg_rsp.rdata;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] wdata);
    logic error;
    logic [31:0] rdata;
    reg_access(1'b1, addr, wdata, error, rdata);
    if (error) begin
      $display("TEST FAILED: write 0x%08x to 0x%04x refused", wdata, addr);
      errors++;
    end
  endtask

  task automatic write_refused(input logic [15:0] addr, input logic [31:0] wdata,
                               input string what);
    logic error;
    logic [31:0] rdata;
    reg_access(1'b1, addr, wdata, error, rdata);
    if (!error) begin
      $display("TEST FAILED: %s: write 0x%08x to 0x%04x accepted", what, wdata, addr);
      errors++;
    end
  endtask

  task automatic read_check(input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic error;
    logic [31:0] rdata;
    reg_access(1'b0, addr, '0, error, rdata);
    if (error || rdata !== expected) begin
      $display("TEST FAILED: %s: read 0x%04x gave 0x%08x error %0d, expected 0x%08x", what, addr,
               rdata, error, expected);
      errors++;
    end
  endtask

  task automatic read_value(input logic [15:0] addr, output logic [31:0] value);
    logic error;
    reg_access(1'b0, addr, '0, error, value);
  endtask

  // synthetic snapshot: one satellite and gaussian noise
  function automatic real gauss();
    real u1 = (real'($urandom) + 1.0) / 4294967297.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * Pi * u2);
  endfunction

  function automatic sample_code_t quantize(real value);
    int code = int'($floor(value / 2.0));
    if (code > 7) code = 7;
    if (code < -8) code = -8;
    return sample_code_t'(code);
  endfunction

  function automatic void build_snapshot(int prn, int delay, longint rate, real amplitude,
                                         real sigma);
    for (int s = 0; s < SnapSamples; s++) begin
      int  m = (s - delay + N) % N;
      int  chip = m * 1023 / N;
      real sign = ca_code[prn][chip] ? -1.0 : 1.0;
      real phase = 2.0 * Pi * real'((rate * s) % Two32) / real'(Two32);
      real re = amplitude * sign * $cos(phase) + sigma * gauss();
      real im = amplitude * sign * $sin(phase) + sigma * gauss();
      snap_mem[0][s/4][s%4] = '{i: quantize(re), q: quantize(im)};
      snap_mem[1][s/4][s%4] = '{i: quantize(sigma * gauss()), q: quantize(sigma * gauss())};
    end
  endfunction

  // reference search of one prn
  typedef struct {
    int          prn;
    longint      peak;
    longint      second;
    longint      noise;
    int          lag;
    int          bin;
    logic [31:0] rate;
    int          reference;
    bit          acc_sat;
    bit          prod_sat;
    bit          fft_sat;
  } expect_t;

  bit acc_flag;

  function automatic longint sat32u(longint value);
    if (value > 64'hFFFF_FFFF) begin
      acc_flag = 1'b1;
      return 64'hFFFF_FFFF;
    end
    return value;
  endfunction

  function automatic expect_t model_search(int prn, band_e band, logic [31:0] centre,
                                           logic [31:0] step, int bin_count, int ms,
                                           logic [10:0] fwd, logic [10:0] inv, int kp);
    expect_t result;
    frame_t xr, xi, cr, ci, fr, fi, zr, zi, yr, yi;
    longint acc[N];
    int code_exp, fwd_exp, inv_exp, reference;
    bit sat;
    result.prn = prn;
    acc_flag = 1'b0;
    result.acc_sat = 0;
    result.prod_sat = 0;
    result.fft_sat = 0;
    result.peak = -1;

    // code spectrum
    for (int m = 0; m < N; m++) begin
      xr[m] = ca_code[prn][m*1023/N] ? -127 : 127;
      xi[m] = 0;
    end
    model_fft(xr, xi, 1'b0, fwd, cr, ci, code_exp, sat);
    result.fft_sat |= sat;
    for (int k = 0; k < N; k++) ci[k] = (ci[k] == -32768) ? 32767 : -ci[k];

    for (int b = 0; b < bin_count; b++) begin
      logic [31:0] rate = centre + 32'(b - bin_count / 2) * step;
      longint peak, second, total;
      int lag;
      for (int n = 0; n < ms; n++) begin
        int total_exp, shift;
        for (int m = 0; m < N; m++) begin
          longint s = longint'(n) * N + m;
          snap_word_t word = snap_mem[band][s/4];
          int li = 2 * int'(word[s%4].i) + 1;
          int lq = 2 * int'(word[s%4].q) + 1;
          logic [31:0] phase = 32'((longint'(rate) * s) % Two32);
          int t = phase[31:24];
          xr[m] = li * carrier_cos[t] + lq * carrier_sin[t];
          xi[m] = lq * carrier_cos[t] - li * carrier_sin[t];
        end
        model_fft(xr, xi, 1'b0, fwd, fr, fi, fwd_exp, sat);
        result.fft_sat |= sat;
        for (int k = 0; k < N; k++) begin
          longint pr = longint'(fr[k]) * cr[k] - longint'(fi[k]) * ci[k];
          longint pi = longint'(fr[k]) * ci[k] + longint'(fi[k]) * cr[k];
          model_sat = 1'b0;
          zr[k] = int'(sat16(rnd(pr, kp)));
          zi[k] = int'(sat16(rnd(pi, kp)));
          result.prod_sat |= model_sat;
        end
        model_fft(zr, zi, 1'b1, inv, yr, yi, inv_exp, sat);
        result.fft_sat |= sat;
        total_exp = fwd_exp + code_exp + inv_exp;
        if (b == 0 && n == 0) reference = total_exp;
        shift = 2 * (total_exp - reference) - Headroom;
        for (int l = 0; l < N; l++) begin
          longint q = longint'(yr[l]) * yr[l] + longint'(yi[l]) * yi[l];
          longint a;
          if (shift >= 0) a = sat32u((shift >= 32) ? ((q != 0) ? 64'h1_0000_0000 : 0) : q << shift);
          else a = (-shift >= 32) ? 0 : q >> (-shift);
          acc[l] = (n == 0) ? a : sat32u(acc[l] + a);
        end
      end
      peak  = -1;
      total = 0;
      for (int l = 0; l < N; l++) begin
        total += acc[l];
        if (acc[l] > peak) begin
          peak = acc[l];
          lag  = l;
        end
      end
      second = 0;
      for (int l = 0; l < N; l++) begin
        int distance = (l - lag + N) % N;
        if (distance > 2 && distance < N - 2 && acc[l] > second) second = acc[l];
      end
      if (peak > result.peak) begin
        result.peak = peak;
        result.second = second;
        result.noise = total / N;
        result.lag = lag;
        result.bin = b;
        result.rate = rate;
      end
    end
    result.reference = reference;
    result.acc_sat   = acc_flag;
    return result;
  endfunction

  // records
  record_t records[$];
  int irq_count;

  always @(posedge clk) begin
    if (rst_n && rec_valid) records.push_back(rec);
    if (rst_n && irq_done) irq_count++;
  end

  function automatic void check_field(string name, longint got, longint expected, int prn);
    if (got != expected) begin
      $display("TEST FAILED: prn %0d %s: got %0d, expected %0d", prn, name, got, expected);
      errors++;
    end
  endfunction

  function automatic void check_record(record_t r, expect_t e, int count, int bin_count, int ms,
                                       int kp);
    check_field("search number", r[31:0], count, e.prn);
    check_field("prn", r[37:32], e.prn, e.prn);
    check_field("band and code", r[41:40], 0, e.prn);
    check_field("status", r[51:48], 0, e.prn);
    check_field("accumulation saturated", r[56], e.acc_sat, e.prn);
    check_field("product saturated", r[57], e.prod_sat, e.prn);
    check_field("fft saturated", r[58], e.fft_sat, e.prn);
    check_field("snapshot start", r[127:64], 64'h0000_0001_2345_6700, e.prn);
    check_field("peak", r[159:128], e.peak, e.prn);
    check_field("second peak", r[191:160], e.second, e.prn);
    check_field("noise floor", r[223:192], e.noise, e.prn);
    check_field("lag", r[234:224], e.lag, e.prn);
    check_field("bin", r[245:240], e.bin, e.prn);
    check_field("rate", r[287:256], e.rate, e.prn);
    check_field("reference", longint'($signed(r[294:288])), e.reference, e.prn);
    check_field("product shift", r[300:296], kp, e.prn);
    check_field("bins", r[325:320], bin_count, e.prn);
    check_field("length", r[332:328], ms, e.prn);
    check_field("unused bits", r[511:333], 0, e.prn);
  endfunction

  // fft model against a double-precision transform
  task automatic check_fft_model();
    frame_t xr, xi, yr, yi;
    int  exponent;
    bit  sat;
    real error_power = 0.0;
    real signal_power = 0.0;
    for (int n = 0; n < N; n++) begin
      xr[n] = int'($urandom_range(2000)) - 1000;
      xi[n] = int'($urandom_range(2000)) - 1000;
    end
    model_fft(xr, xi, 1'b0, 11'h7FF, yr, yi, exponent, sat);
    for (int k = 0; k < N; k += 37) begin
      real sr = 0.0;
      real si = 0.0;
      for (int n = 0; n < N; n++) begin
        real angle = -2.0 * Pi * real'((longint'(n) * k) % N) / N;
        sr += xr[n] * $cos(angle) - xi[n] * $sin(angle);
        si += xr[n] * $sin(angle) + xi[n] * $cos(angle);
      end
      error_power += (yr[k] * (2.0 ** exponent) - sr) ** 2 + (yi[k] * (2.0 ** exponent) - si) ** 2;
      signal_power += sr ** 2 + si ** 2;
    end
    if (error_power / signal_power > 1.0e-4) begin
      $display("TEST FAILED: fft model error ratio %g", error_power / signal_power);
      errors++;
    end
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    while (search_busy != 2'b00 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (search_busy != 2'b00) begin
      $display("TEST FAILED: search still busy after %0d cycles", limit);
      errors++;
    end
  endtask

  // search test: three prns, the satellite on one of them
  localparam int SignalPrn = 7;
  localparam int SignalDelay = 1234;
  localparam int SignalBin = 3;

  task automatic run_search();
    int prns[3] = '{3, SignalPrn, 12};
    int bin_count = 5;
    int ms = 3;
    int kp;
    logic [31:0] centre = 32'h0010_0000;
    logic [31:0] step = 32'd1048576;
    logic [31:0] cycles;
    longint rate;
    expect_t expected[3];

    if (!$value$plusargs("kp=%d", kp)) kp = 12;
    rate = longint'(centre) + longint'(SignalBin - bin_count / 2) * step + 1000;
    build_snapshot(SignalPrn, SignalDelay, rate, 2.0, 4.0);

    write_ok(16'h1104, 32'd0);
    write_ok(16'h1108,
             (32'd1 << (prns[0] - 1)) | (32'd1 << (prns[1] - 1)) | (32'd1 << (prns[2] - 1)));
    write_ok(16'h110C, centre);
    write_ok(16'h1110, step);
    write_ok(16'h1114, bin_count);
    write_ok(16'h1118, ms);
    write_ok(16'h1120, kp);
    read_check(16'h111C, {5'h0, SchedInv, 5'h0, SchedFwd}, "schedule reset value");

    // start refused without a snapshot
    write_refused(16'h1100, 32'd1, "start without snapshot");
    snap_status[0] <= '{valid: 1'b1, capturing: 1'b0, invalid: 1'b0, start: 64'h1_2345_6700};
    snap_status[1] <= '{valid: 1'b0, capturing: 1'b1, invalid: 1'b0, start: '0};

    write_ok(16'h1100, 32'd1);
    read_value(16'h1124, cycles);
    if (!cycles[0]) begin
      $display("TEST FAILED: status not busy after the start");
      errors++;
    end
    write_refused(16'h1100, 32'd1, "start while busy");
    write_refused(16'h1114, 32'd7, "bin_count while busy");
    read_check(16'h1114, bin_count, "bin_count unchanged");

    for (int p = 0; p < 3; p++) begin
      expected[p] =
          model_search(prns[p], BandL1, centre, step, bin_count, ms, SchedFwd, SchedInv, kp);
    end

    wait_idle(MaxCycles);
    repeat (10) @(posedge clk);

    if (records.size() != 3) begin
      $display("TEST FAILED: %0d records, expected 3", records.size());
      errors++;
    end else begin
      for (int p = 0; p < 3; p++) check_record(records[p], expected[p], 1, bin_count, ms, kp);
      if (records[1][234:224] != SignalDelay || records[1][245:240] != SignalBin) begin
        $display("TEST FAILED: signal found at lag %0d bin %0d", records[1][234:224],
                 records[1][245:240]);
        errors++;
      end
      if (records[1][159:128] < 4 * records[1][191:160]) begin
        $display("TEST FAILED: weak peak %0d against second %0d", records[1][159:128],
                 records[1][191:160]);
        errors++;
      end
      for (int k = 0; k < 16; k++) begin
        read_check(16'h1140 + 16'(4 * k), records[2][32*k+:32], "result view");
      end
    end
    if (irq_count != 1) begin
      $display("TEST FAILED: %0d done interrupts, expected 1", irq_count);
      errors++;
    end
    read_check(16'h1128, 32'd1, "search count");
    read_check(16'h1124, {18'h0, 6'(prns[2]), 7'h0, 1'b0}, "status after search");
    read_value(16'h112C, cycles);
    $display("search of 3 prns, %0d bins, %0d ms took %0d cycles", bin_count, ms, cycles);
    for (int p = 0; p < 3; p++) begin
      $display("prn %0d flags %b: peak %0d second %0d noise %0d lag %0d bin %0d",
               records[p][37:32], records[p][58:56], records[p][159:128], records[p][191:160],
               records[p][223:192], records[p][234:224], records[p][245:240]);
    end
  endtask

  // refusals and a reset in the middle of a search
  task automatic run_errors();
    build_snapshot(SignalPrn, SignalDelay, 0, 2.0, 4.0);
    snap_status[0] <= '{valid: 1'b1, capturing: 1'b0, invalid: 1'b0, start: 64'h1_2345_6700};
    snap_status[1] <= '{valid: 1'b1, capturing: 1'b0, invalid: 1'b1, start: '0};

    write_refused(16'h1114, 32'd0, "zero bin_count");
    write_refused(16'h1114, 32'd64, "64 bin_count");
    write_refused(16'h1118, 32'd0, "zero length");
    write_refused(16'h1118, 32'd21, "21 ms");
    write_refused(16'h111C, 32'h0000_0800, "schedule bit 11");
    write_refused(16'h1120, 32'd32, "shift 32");
    write_refused(16'h1104, 32'd4, "mode bit 2");
    write_refused(16'h1124, 32'd0, "status is read only");
    write_refused(16'h1130, 32'd0, "unmapped address");
    write_refused(16'h1100, 32'd2, "start value 2");
    read_check(16'h1114, 32'd21, "bin_count reset value");
    read_check(16'h1118, 32'd10, "length reset value");
    read_check(16'h1110, 32'd1048576, "step reset value");
    read_check(16'h1004, {16'hC0DE, 16'h1004}, "decimator range forwarded");

    write_refused(16'h1100, 32'd1, "start with no prns");
    write_ok(16'h1108, 32'h0000_0041);
    write_ok(16'h1104, 32'd2);
    write_refused(16'h1100, 32'd1, "start of a cm search");
    write_ok(16'h1104, 32'd1);
    write_refused(16'h1100, 32'd1, "start on an invalid l2 snapshot");
    write_ok(16'h1104, 32'd0);
    write_ok(16'h1100, 32'd0);
    if (search_busy != 2'b00) begin
      $display("TEST FAILED: a write of 0 started a search");
      errors++;
    end

    // reset in the middle of a search
    write_ok(16'h1114, 32'd3);
    write_ok(16'h1118, 32'd2);
    write_ok(16'h1100, 32'd1);
    repeat (5000) @(posedge clk);
    if (search_busy != 2'b01) begin
      $display("TEST FAILED: search not running on l1");
      errors++;
    end
    reset_dut();
    repeat (20000) @(posedge clk);
    if (search_busy != 2'b00 || records.size() != 0 || irq_count != 0) begin
      $display("TEST FAILED: search survived the reset (%0d records, %0d interrupts)",
               records.size(), irq_count);
      errors++;
    end
    read_check(16'h1114, 32'd21, "bin_count after reset");
    read_check(16'h1108, 32'd0, "prns after reset");

    // a complete short search after the reset
    write_ok(16'h1108, 32'h0000_0040);
    write_ok(16'h1114, 32'd1);
    write_ok(16'h1118, 32'd1);
    write_ok(16'h1100, 32'd1);
    wait_idle(MaxCycles);
    repeat (10) @(posedge clk);
    if (records.size() != 1 || irq_count != 1) begin
      $display("TEST FAILED: %0d records and %0d interrupts after one single-prn search",
               records.size(), irq_count);
      errors++;
    end else begin
      expect_t e = model_search(7, BandL1, 0, 1048576, 1, 1, SchedFwd, SchedInv, ShiftReset);
      check_record(records[0], e, 1, 1, 1, ShiftReset);
    end
  endtask

  // saturation: a faint first millisecond sets the reference, a loud second one clips
  task automatic run_saturate();
    expect_t e;
    build_snapshot(SignalPrn, SignalDelay, 0, 14.0, 0.5);
    for (int s = 0; s < N; s++) begin
      snap_mem[0][s/4][s%4] = '{
          i: sample_code_t'($urandom_range(1) ? 0 : -1),
          q: sample_code_t'($urandom_range(1) ? 0 : -1)
      };
    end
    snap_status[0] <= '{valid: 1'b1, capturing: 1'b0, invalid: 1'b0, start: 64'h1_2345_6700};
    write_ok(16'h1108, 32'd1 << (SignalPrn - 1));
    write_ok(16'h1114, 32'd1);
    write_ok(16'h1118, 32'd3);
    write_ok(16'h1120, 32'd2);
    write_ok(16'h1100, 32'd1);
    e = model_search(SignalPrn, BandL1, 0, 1048576, 1, 3, SchedFwd, SchedInv, 2);
    wait_idle(MaxCycles);
    repeat (10) @(posedge clk);
    if (!e.acc_sat) begin
      $display("TEST FAILED: the model does not saturate on this input");
      errors++;
    end
    if (records.size() != 1) begin
      $display("TEST FAILED: %0d records, expected 1", records.size());
      errors++;
    end else begin
      check_record(records[0], e, 1, 1, 3, 2);
    end
  endtask

  // snapshot latch store: latches of both kinds, reads that meet writes, release
  function automatic logic [31:0] latch_view(latch_t entry, int k);
    case (k)
      0: return entry.sample[31:0];
      1: return entry.sample[63:32];
      2: return entry.nco.carr_frac;
      3: return entry.nco.carr_int;
      4: return entry.nco.code_frac;
      5: return {1'b0, entry.nco.aid_rem, 1'b0, entry.nco.code_period, 1'b0, entry.nco.code_chip};
      6: return entry.rates.carr_rate;
      7: return entry.rates.code_rate;
      8: return entry.rates.aid_q;
      9: return {19'h0, entry.rates.int_len, entry.rates.aid_en, entry.rates.aid_r};
      10: return {15'h0, entry.kind, 2'h0, entry.chan, entry.gen};
      default: return '0;
    endcase
  endfunction

  sample_index_t latch_start = 64'h0000_0002_0000_1100;

  function automatic latch_t random_latch(latch_kind_e kind, int chan);
    latch_t entry;
    logic [$bits(latch_t)-1:0] bits;
    for (int b = 0; b < $bits(latch_t); b += 32) bits[b+:32] = $urandom;
    entry = latch_t'(bits);
    entry.kind = kind;
    entry.chan = channel_t'(chan);
    entry.sample = latch_start;
    return entry;
  endfunction

  latch_t latch_model[NumL1Channels];
  bit latch_held[NumL1Channels];

  task automatic send_latch(latch_t entry);
    @(posedge clk);
    latch_valid <= 1'b1;
    latch <= entry;
    @(posedge clk);
    latch_valid <= 1'b0;
    if (entry.kind == LatchSnapshot && entry.chan < NumL1Channels && snap_status[0].capturing
        && entry.sample == snap_status[0].start) begin
      latch_model[entry.chan] = entry;
      latch_held[entry.chan]  = 1'b1;
    end
  endtask

  task automatic check_latches(string what);
    logic [31:0] held = '0;
    for (int c = 0; c < NumL1Channels; c++) held[c] = latch_held[c];
    read_check(16'h1130, held, {what, ": held mask"});
    for (int c = 0; c < NumL1Channels; c++) begin
      for (int k = 0; k < 16; k++) begin
        logic [31:0] expected = latch_held[c] ? latch_view(latch_model[c], k) : '0;
        read_check(16'h1200 + 16'(64 * c + 4 * k), expected, $sformatf(
                   "%s: channel %0d word %0d", what, c, k));
      end
    end
  endtask

  task automatic run_latches();
    latch_t stray;
    check_latches("after reset");

    // nothing is taken while no capture runs
    send_latch(random_latch(LatchSnapshot, 3));
    check_latches("no capture");
    snap_status[0] <= '{valid: 1'b0, capturing: 1'b1, invalid: 1'b0, start: latch_start};
    @(posedge clk);

    // a latch of another start is ignored
    stray = random_latch(LatchSnapshot, 3);
    stray.sample = latch_start + 256;
    send_latch(stray);
    check_latches("other start");

    // snapshot latches of every l1 channel, epoch latches and l2 latches are ignored
    for (int c = 0; c < NumL1Channels; c++) begin
      send_latch(random_latch(LatchSnapshot, c));
      send_latch(random_latch(LatchEpoch, c));
    end
    send_latch(random_latch(LatchSnapshot, 25));
    check_latches("all channels");

    // reads while latches stream in every cycle
    fork
      begin
        for (int k = 0; k < 200; k++) begin
          latch_t entry = random_latch(LatchSnapshot, $urandom_range(NumL1Channels - 1));
          @(posedge clk);
          latch_valid <= 1'b1;
          latch <= entry;
          latch_model[entry.chan] = entry;
        end
        @(posedge clk);
        latch_valid <= 1'b0;
      end
      begin
        for (int k = 0; k < 20; k++) begin
          logic [31:0] value;
          read_value(16'h1130, value);
          if (value != 32'h000F_FFFF) begin
            $display("TEST FAILED: held mask 0x%08x during the stream", value);
            errors++;
          end
          read_value(16'h1200 + 16'(64 * $urandom_range(19) + 4 * $urandom_range(10)), value);
        end
      end
    join
    repeat (4) @(posedge clk);
    check_latches("after the stream");

    // a release drops every entry, and a late latch of the old start is ignored
    @(posedge clk);
    snap_release   <= 1'b1;
    snap_status[0] <= '0;
    @(posedge clk);
    snap_release <= 1'b0;
    for (int c = 0; c < NumL1Channels; c++) latch_held[c] = 1'b0;
    send_latch(random_latch(LatchSnapshot, 4));
    check_latches("after the release");
    snap_status[0] <= '{valid: 1'b0, capturing: 1'b1, invalid: 1'b0, start: latch_start};
    @(posedge clk);
    send_latch(random_latch(LatchSnapshot, 4));
    check_latches("new snapshot");
  endtask

  // cm search: code positions of the 20 ms period, chips of one prn from the lfsr
  localparam int CmPositions = 40960;
  localparam logic [26:0] CmPoly = 27'o445112474;
  localparam logic [26:0] CmState = 27'o742417664;

  bit cm_code[10230];
  bit cl_code[10230];

  function automatic void build_cm(logic [26:0] state);
    logic [26:0] s = state;
    for (int j = 0; j < 10230; j++) begin
      cm_code[j] = s[0];
      s = lfsr_next(s, CmPoly);
      cl_code[j] = $urandom_range(1);
    end
  endfunction

  function automatic int floor_div(longint a, longint b);
    longint q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
    return int'(q);
  endfunction

  // l2 snapshot with the cm code at position d and the cl slots filled
  function automatic void build_l2(int d, longint rate, real amplitude, real sigma);
    for (int s = 0; s < SnapSamples; s++) begin
      int  u = (s + d) % CmPositions;
      int  k = int'((longint'(u) * 1023) / 2048);
      bit  chip = (k % 2 == 0) ? cm_code[k/2] : cl_code[k/2];
      real sign = chip ? -1.0 : 1.0;
      real phase = 2.0 * Pi * real'((rate * s) % Two32) / real'(Two32);
      real re = amplitude * sign * $cos(phase) + sigma * gauss();
      real im = amplitude * sign * $sin(phase) + sigma * gauss();
      snap_mem[1][s/4][s%4] = '{i: quantize(re), q: quantize(im)};
    end
  endfunction

  typedef struct {
    expect_t base;
    int      start;
    int      position;
    int      chip;
    logic [31:0] centre;
  } cm_expect_t;

  function automatic cm_expect_t model_cm(int prn, int start, int width_log, logic [31:0] centre,
                                          logic [31:0] step, int bin_count, int segments,
                                          logic [10:0] fwd, logic [10:0] inv, int kp);
    cm_expect_t result;
    expect_t e;
    frame_t xr, xi, cr, ci, fr, fi, zr, zi, yr, yi;
    longint acc[N];
    int width = 1 << width_log;
    int anchor = (start + width - 1) % CmPositions;
    int code_exp, fwd_exp, inv_exp, reference;
    bit sat;
    e.prn = prn;
    e.acc_sat = 0;
    e.prod_sat = 0;
    e.fft_sat = 0;
    e.peak = -1;
    acc_flag = 1'b0;
    for (int b = 0; b < bin_count; b++) begin
      logic [31:0] rate = centre + 32'(b - bin_count / 2) * step;
      longint peak, second, total;
      int lag;
      for (int n = 0; n < segments; n++) begin
        int total_exp, shift;
        for (int m = 0; m < N; m++) begin
          xi[m] = 0;
          xr[m] = 0;
          if (m < 1024) begin
            int u = (anchor + 1024 * n + m) % CmPositions;
            int k = int'((longint'(u) * 1023) / 2048);
            if (k % 2 == 0) xr[m] = cm_code[k/2] ? -127 : 127;
          end
        end
        model_fft(xr, xi, 1'b0, fwd, cr, ci, code_exp, sat);
        e.fft_sat |= sat;
        for (int k = 0; k < N; k++) ci[k] = (ci[k] == -32768) ? 32767 : -ci[k];
        for (int m = 0; m < N; m++) begin
          longint s = 1024 * longint'(n) + m;
          snap_word_t word = snap_mem[1][s/4];
          int li = 2 * int'(word[s%4].i) + 1;
          int lq = 2 * int'(word[s%4].q) + 1;
          logic [31:0] phase = 32'((longint'(rate) * s) % Two32);
          int t = phase[31:24];
          xr[m] = li * carrier_cos[t] + lq * carrier_sin[t];
          xi[m] = lq * carrier_cos[t] - li * carrier_sin[t];
        end
        model_fft(xr, xi, 1'b0, fwd, fr, fi, fwd_exp, sat);
        e.fft_sat |= sat;
        for (int k = 0; k < N; k++) begin
          longint pr = longint'(fr[k]) * cr[k] - longint'(fi[k]) * ci[k];
          longint pi = longint'(fr[k]) * ci[k] + longint'(fi[k]) * cr[k];
          model_sat = 1'b0;
          zr[k] = int'(sat16(rnd(pr, kp)));
          zi[k] = int'(sat16(rnd(pi, kp)));
          e.prod_sat |= model_sat;
        end
        model_fft(zr, zi, 1'b1, inv, yr, yi, inv_exp, sat);
        e.fft_sat |= sat;
        total_exp = fwd_exp + code_exp + inv_exp;
        if (b == 0 && n == 0) reference = total_exp;
        shift = 2 * (total_exp - reference) - Headroom;
        for (int l = 0; l < N; l++) begin
          longint q = longint'(yr[l]) * yr[l] + longint'(yi[l]) * yi[l];
          longint a;
          if (shift >= 0) a = sat32u((shift >= 32) ? ((q != 0) ? 64'h1_0000_0000 : 0) : q << shift);
          else a = (-shift >= 32) ? 0 : q >> (-shift);
          acc[l] = (n == 0) ? a : sat32u(acc[l] + a);
        end
      end
      peak  = -1;
      total = 0;
      for (int l = 0; l < width; l++) begin
        total += acc[l];
        if (acc[l] > peak) begin
          peak = acc[l];
          lag  = l;
        end
      end
      second = 0;
      for (int l = 0; l < width; l++) begin
        if ((l - lag > 4 || lag - l > 4) && acc[l] > second) second = acc[l];
      end
      if (peak > e.peak) begin
        e.peak = peak;
        e.second = second;
        e.noise = total / width;
        e.lag = lag;
        e.bin = b;
        e.rate = rate;
      end
    end
    e.reference = reference;
    e.acc_sat = acc_flag;
    result.base = e;
    result.start = start;
    result.position = (anchor - e.lag + CmPositions) % CmPositions;
    result.chip = int'((longint'(result.position) * 1023) / 4096);
    result.centre = centre;
    return result;
  endfunction

  function automatic void check_cm_record(record_t r, cm_expect_t c, int count, int bin_count,
                                          int segments, int kp, int width_log, bit from_l1,
                                          int chan);
    expect_t e = c.base;
    check_field("search number", r[31:0], count, e.prn);
    check_field("prn", r[37:32], e.prn, e.prn);
    check_field("band and code", r[41:40], 3, e.prn);
    check_field("status", r[51:48], 0, e.prn);
    check_field("accumulation saturated", r[56], e.acc_sat, e.prn);
    check_field("product saturated", r[57], e.prod_sat, e.prn);
    check_field("fft saturated", r[58], e.fft_sat, e.prn);
    check_field("snapshot start", r[127:64], 64'h0000_0001_2345_6700, e.prn);
    check_field("peak", r[159:128], e.peak, e.prn);
    check_field("second peak", r[191:160], e.second, e.prn);
    check_field("noise floor", r[223:192], e.noise, e.prn);
    check_field("lag", r[234:224], e.lag, e.prn);
    check_field("bin", r[245:240], e.bin, e.prn);
    check_field("rate", r[287:256], e.rate, e.prn);
    check_field("reference", longint'($signed(r[294:288])), e.reference, e.prn);
    check_field("product shift", r[300:296], kp, e.prn);
    check_field("bins", r[325:320], bin_count, e.prn);
    check_field("length", r[332:328], segments, e.prn);
    check_field("code position", r[399:384], c.position, e.prn);
    check_field("cm chip", r[413:400], c.chip, e.prn);
    check_field("window start", r[431:416], c.start, e.prn);
    check_field("width", r[435:432], width_log, e.prn);
    check_field("source", r[436], from_l1, e.prn);
    check_field("source channel", r[444:440], from_l1 ? chan : 0, e.prn);
    check_field("centre", r[479:448], c.centre, e.prn);
    check_field("unused bits", {r[511:480], r[447:445], r[439:437], r[415:414], r[383:333],
                                r[319:301], r[295], r[255:246], r[239:235], r[63:59],
                                r[55:52], r[47:42], r[39:38]}, 0, e.prn);
  endfunction

  function automatic void check_cm_error(record_t r, int prn, int status, int count,
                                         int bin_count, int segments, int chan);
    check_field("search number", r[31:0], count, prn);
    check_field("prn", r[37:32], prn, prn);
    check_field("band and code", r[41:40], 3, prn);
    check_field("status", r[51:48], status, prn);
    check_field("snapshot start", r[127:64], 64'h0000_0001_2345_6700, prn);
    check_field("bins", r[325:320], bin_count, prn);
    check_field("length", r[332:328], segments, prn);
    check_field("source", r[436], 1, prn);
    check_field("source channel", r[444:440], chan, prn);
    check_field("other fields", {r[511:445], r[439:437], r[435:333], r[319:128], r[63:52],
                                 r[47:42], r[39:38]}, 0, prn);
  endfunction

  task automatic cm_registers(int prn, int width_log, int bin_count, int segments, int kp,
                              logic [31:0] centre, logic [31:0] step);
    write_ok(16'h1104, 32'd3);
    write_ok(16'h1108, 32'd1 << (prn - 1));
    write_ok(16'h110C, centre);
    write_ok(16'h1110, step);
    write_ok(16'h1114, bin_count);
    write_ok(16'h1118, segments);
    write_ok(16'h1120, kp);
    write_ok(16'h113C, 32'(CmState));
  endtask

  // host window: the satellite sits inside a 64-lag window
  localparam int CmPrn = 5;
  localparam int CmPosition = 23461;
  localparam int CmSegments = 4;
  localparam int CmBins = 3;

  task automatic run_cm_host();
    int width_log = 6;
    int chip = 5845;
    int start = floor_div(4096 * chip + 1022, 1023);
    int kp = 16;
    logic [31:0] centre = 32'hFFF0_0000;
    logic [31:0] step = 32'd1048576;
    longint rate;
    cm_expect_t c;

    rate = longint'($signed(centre)) + step + 700;

    build_cm(CmState);
    build_l2(CmPosition, rate, 2.0, 4.0);
    snap_status[1] <= '{valid: 1'b1, capturing: 1'b0, invalid: 1'b0, start: 64'h1_2345_6700};

    // register fields and their limits
    read_check(16'h1134, 32'h000A_0000, "cm window reset value");
    read_check(16'h1138, 32'd0, "cm source reset value");
    write_refused(16'h1134, 32'd10230, "cm start chip 10230");
    write_refused(16'h1134, 32'h000B_0000, "cm width 2^11");
    write_refused(16'h1134, 32'h0000_4000, "cm window bit 14");
    write_refused(16'h1138, 32'h0000_1401, "cm channel 20");
    write_refused(16'h1138, 32'h0000_0002, "cm source bit 1");
    write_refused(16'h113C, 32'h0800_0000, "cm state bit 27");
    write_ok(16'h1134, {12'h0, 4'(width_log), 2'h0, 14'(chip)});
    write_ok(16'h1138, 32'd0);
    read_check(16'h1134, {12'h0, 4'(width_log), 2'h0, 14'(chip)}, "cm window");
    cm_registers(CmPrn, width_log, CmBins, CmSegments, kp, centre, step);
    read_check(16'h113C, 32'(CmState), "cm state");

    // start rules for the band, the code and the prn mask
    write_ok(16'h1108, 32'h0000_0011);
    write_refused(16'h1100, 32'd1, "cm start with two prns");
    write_ok(16'h1108, 32'd1 << (CmPrn - 1));
    write_ok(16'h1104, 32'd2);
    write_refused(16'h1100, 32'd1, "cm on l1");
    write_ok(16'h1104, 32'd3);
    snap_status[1].invalid <= 1'b1;
    write_refused(16'h1100, 32'd1, "cm on an invalid l2 snapshot");
    snap_status[1].invalid <= 1'b0;

    write_ok(16'h1100, 32'd1);
    if (search_busy != 2'b10) begin
      $display("TEST FAILED: cm search not running on l2");
      errors++;
    end
    write_refused(16'h1134, 32'd0, "cm window while busy");
    c = model_cm(CmPrn, start, width_log, centre, step, CmBins, CmSegments, SchedFwd, SchedInv,
                 kp);
    wait_idle(MaxCycles);
    repeat (10) @(posedge clk);
    if (records.size() != 1 || irq_count != 1) begin
      $display("TEST FAILED: %0d records and %0d interrupts", records.size(), irq_count);
      errors++;
    end else begin
      check_cm_record(records[0], c, 1, CmBins, CmSegments, kp, width_log, 1'b0, 0);
      if (records[0][399:384] != CmPosition || records[0][245:240] != 2) begin
        $display("TEST FAILED: cm signal found at position %0d bin %0d", records[0][399:384],
                 records[0][245:240]);
        errors++;
      end
      $display("cm prn %0d: peak %0d second %0d noise %0d lag %0d position %0d chip %0d bin %0d",
               CmPrn, records[0][159:128], records[0][191:160], records[0][223:192],
               records[0][234:224], records[0][399:384], records[0][413:400],
               records[0][245:240]);
    end
    read_check(16'h1128, 32'd1, "search count");
  endtask

  // window and doppler from an l1 channel, and the three source errors
  localparam int CmChan = 6;

  task automatic send_fields(int chan, int gen, bit lock, bit sync);
    @(posedge clk);
    fields_valid <= 1'b1;
    fields <= '0;
    fields.chan <= channel_t'(chan);
    fields.gen <= generation_t'(gen);
    fields.lock.phase_lock <= lock;
    fields.lock.bit_sync <= sync;
    @(posedge clk);
    fields_valid <= 1'b0;
  endtask

  task automatic cm_l1_search(int width_log, int count, output record_t r);
    write_ok(16'h1134, {12'h0, 4'(width_log), 2'h0, 14'd0});
    write_ok(16'h1138, {19'h0, 5'(CmChan), 7'h0, 1'b1});
    write_ok(16'h1100, 32'd1);
    wait_idle(MaxCycles);
    repeat (10) @(posedge clk);
    if (records.size() != count || irq_count != count) begin
      $display("TEST FAILED: %0d records and %0d interrupts, expected %0d", records.size(),
               irq_count, count);
      errors++;
      r = '0;
    end else begin
      r = records[count-1];
    end
  endtask

  task automatic run_cm_l1();
    latch_t entry;
    record_t r;
    int width_log = 5;
    int kp = 16;
    logic [31:0] step = 32'd524288;
    longint d1;
    int centre;
    int u;
    int start;
    int position;
    cm_expect_t c;

    // l1 channel: 1.5 kHz above the if, period 11 and chip 437.3 since the bit edge
    l1_if_rate = 32'h4050_0000;
    entry = '0;
    entry.kind = LatchSnapshot;
    entry.chan = channel_t'(CmChan);
    entry.gen = 8'd9;
    entry.sample = 64'h1_2345_6700;
    entry.nco.code_period = 7'd11;
    entry.nco.code_chip = 15'd437;
    entry.nco.code_frac = 32'h4CCC_CCCD;
    entry.rates.carr_rate = l1_if_rate + 32'd393_429;
    d1 = longint'($signed(entry.rates.carr_rate)) - longint'($signed(l1_if_rate));
    centre = floor_div(1395 * d1 + 112, 224);
    u = 2048 * 11 + floor_div(2048 * 437 + (32'h4CCC_CCCD >> 21), 1023);
    start = (u - (1 << (width_log - 1)) + CmPositions) % CmPositions;
    position = u + 3;

    build_snapshot(SignalPrn, SignalDelay, 0, 2.0, 4.0);
    build_cm(CmState);
    build_l2(position, longint'(centre) + 200, 2.0, 4.0);
    snap_status[0] <= '{valid: 1'b0, capturing: 1'b1, invalid: 1'b0, start: 64'h1_2345_6700};
    snap_status[1] <= '{valid: 1'b0, capturing: 1'b1, invalid: 1'b0, start: 64'h1_2345_6700};
    @(posedge clk);
    snap_status[0] <= '{valid: 1'b1, capturing: 1'b0, invalid: 1'b0, start: 64'h1_2345_6700};
    snap_status[1] <= '{valid: 1'b1, capturing: 1'b0, invalid: 1'b0, start: 64'h1_2345_6700};

    // an l1 search of the same snapshot comes first and leaves the store alone
    write_ok(16'h1108, 32'd1 << (SignalPrn - 1));
    write_ok(16'h1114, 32'd1);
    write_ok(16'h1118, 32'd1);
    write_ok(16'h1100, 32'd1);
    wait_idle(MaxCycles);
    repeat (10) @(posedge clk);
    if (records.size() != 1) begin
      $display("TEST FAILED: %0d records after the l1 search", records.size());
      errors++;
    end else begin
      expect_t e = model_search(SignalPrn, BandL1, 0, 1048576, 1, 1, SchedFwd, SchedInv,
                                ShiftReset);
      check_record(records[0], e, 1, 1, 1, ShiftReset);
    end
    cm_registers(CmPrn, width_log, 3, CmSegments, kp, 32'h1234_5678, step);

    // no latch held for the channel
    cm_l1_search(width_log, 2, r);
    check_cm_error(r, CmPrn, 1, 2, 3, CmSegments, CmChan);

    // latch held, no fields, then fields of another generation, then no bit sync
    snap_status[0] <= '{valid: 1'b0, capturing: 1'b1, invalid: 1'b0, start: 64'h1_2345_6700};
    send_latch(entry);
    snap_status[0] <= '{valid: 1'b1, capturing: 1'b0, invalid: 1'b0, start: 64'h1_2345_6700};
    cm_l1_search(width_log, 3, r);
    check_cm_error(r, CmPrn, 2, 3, 3, CmSegments, CmChan);
    send_fields(CmChan, 8, 1'b1, 1'b1);
    cm_l1_search(width_log, 4, r);
    check_cm_error(r, CmPrn, 2, 4, 3, CmSegments, CmChan);
    send_fields(CmChan, 9, 1'b0, 1'b1);
    cm_l1_search(width_log, 5, r);
    check_cm_error(r, CmPrn, 2, 5, 3, CmSegments, CmChan);
    send_fields(CmChan, 9, 1'b1, 1'b0);
    cm_l1_search(width_log, 6, r);
    check_cm_error(r, CmPrn, 3, 6, 3, CmSegments, CmChan);

    // locked and synchronized: the search runs on the window and centre from the latch
    send_fields(CmChan + 1, 9, 1'b0, 1'b0);
    send_fields(CmChan, 9, 1'b1, 1'b1);
    c = model_cm(CmPrn, start, width_log, 32'(centre), step, 3, CmSegments, SchedFwd, SchedInv,
                 kp);
    cm_l1_search(width_log, 7, r);
    check_cm_record(r, c, 7, 3, CmSegments, kp, width_log, 1'b1, CmChan);
    if (r[399:384] != position || r[245:240] != 1) begin
      $display("TEST FAILED: cm signal found at position %0d bin %0d, expected %0d bin 1",
               r[399:384], r[245:240], position);
      errors++;
    end
    $display("cm from l1: start %0d centre %0d position %0d chip %0d", start, centre, r[399:384],
             r[413:400]);

    // a negative doppler rounds the other way
    entry.rates.carr_rate = l1_if_rate - 32'd611_011;
    snap_status[0] <= '{valid: 1'b0, capturing: 1'b1, invalid: 1'b0, start: 64'h1_2345_6700};
    send_latch(entry);
    snap_status[0] <= '{valid: 1'b1, capturing: 1'b0, invalid: 1'b0, start: 64'h1_2345_6700};
    d1 = longint'($signed(entry.rates.carr_rate)) - longint'($signed(l1_if_rate));
    centre = floor_div(1395 * d1 + 112, 224);
    cm_l1_search(width_log, 8, r);
    check_field("negative centre", r[479:448], longint'(centre) & 64'hFFFF_FFFF, CmPrn);
  endtask

  // full search: 32 prns, 21 bins, 10 ms against the 8 M cycle budget
  task automatic run_budget();
    logic [31:0] cycles;
    build_snapshot(SignalPrn, SignalDelay, 64'd1048576, 2.0, 4.0);
    snap_status[0] <= '{valid: 1'b1, capturing: 1'b0, invalid: 1'b0, start: 64'h1_2345_6700};
    write_ok(16'h1108, 32'hFFFF_FFFF);
    write_ok(16'h1100, 32'd1);
    wait_idle(16_000_000);
    repeat (10) @(posedge clk);
    read_value(16'h112C, cycles);
    $display("search of 32 prns, 21 bins, 10 ms took %0d cycles", cycles);
    if (records.size() != 32 || irq_count != 1) begin
      $display("TEST FAILED: %0d records and %0d interrupts", records.size(), irq_count);
      errors++;
    end else if (records[SignalPrn-1][234:224] != SignalDelay
                 || records[SignalPrn-1][245:240] != 11) begin
      $display("TEST FAILED: signal found at lag %0d bin %0d", records[SignalPrn-1][234:224],
               records[SignalPrn-1][245:240]);
      errors++;
    end
    if (cycles >= 8_000_000) begin
      $display("TEST FAILED: %0d cycles, budget 8000000", cycles);
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "search";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    irq_count = 0;
    reg_req = '0;
    latch_valid = 1'b0;
    latch = '0;
    snap_release = 1'b0;
    snap_status = '0;
    lfsr_poly = CmPoly;
    l1_if_rate = '0;
    fields_valid = 1'b0;
    fields = '0;
    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;
    build_ca();
    build_tables();
    check_fft_model();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (test == "search") run_search();
    else if (test == "errors") run_errors();
    else if (test == "budget") run_budget();
    else if (test == "latches") run_latches();
    else if (test == "saturate") run_saturate();
    else if (test == "cm_host") run_cm_host();
    else if (test == "cm_l1") run_cm_l1();
    else begin
      $display("TEST FAILED: unknown test %s", test);
      errors++;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 16_000_000 * 2);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
