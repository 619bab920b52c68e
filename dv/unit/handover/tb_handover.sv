module tb_handover;
  import hwk_pkg::*;
  import hwk_lock_pkg::*;

  localparam int unsigned Periods = 75;
  localparam int unsigned MaxLatency = 100;
  localparam logic [26:0] Poly = 27'o445112474;

  logic clk;
  logic rst_n;
  ho_cfg_t cfg;
  dump_shift_t iq_shift;
  lfsr_state_t [LfsrW-1:0] jump_rows;
  logic clear_valid;
  channel_t clear_chan;
  chan_mode_e clear_mode;
  logic clear_hold;
  lfsr_state_t clear_reset;
  logic in_valid;
  logic in_ready;
  ho_in_t in_data;
  logic out_valid;
  ho_out_t out_data;
  ho_status_vec_t status;

  hwk_lock_handover u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .iq_shift_i      (iq_shift),
      .jump_row_i      (jump_rows),
      .clear_valid_i   (clear_valid),
      .clear_chan_i    (clear_chan),
      .clear_mode_i    (clear_mode),
      .clear_hold_i    (clear_hold),
      .clear_cl_reset_i(clear_reset),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_i            (in_data),
      .out_valid_o     (out_valid),
      .out_o           (out_data),
      .status_o        (status)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int errors = 0;
  int checked = 0;
  int worst_latency = 0;
  int long_dumps = 0;
  int l2_dumps = 0;
  string test_name;
  int seed;

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0t %s", $time, msg);
  endtask

  // The model functions are kept out of line (no_inline_task), because every call is otherwise
  // copied into the test coroutine and gcc then takes many minutes on it. They touch only bench
  // variables, so the IMPURE warning is waived.
  /* verilator lint_off IMPURE */

  // gf(2) arithmetic of the bench, independent of the jump unit
  bit [26:0] rows[27];

  function automatic bit [26:0] mat_vec(bit [26:0] state);
    /*verilator no_inline_task*/
    bit [26:0] result;
    for (int r = 0; r < 27; r++) begin
      result[r] = ^(rows[r] & state);
    end
    return result;
  endfunction

  function automatic bit [26:0] lfsr_step(bit [26:0] state);
    /*verilator no_inline_task*/
    return (state >> 1) ^ (state[0] ? Poly : 27'd0);
  endfunction

  // channel model, written from the handover rules of the lock specification
  typedef struct {
    ho_phase_e   phase;
    bit          pass;
    bit          allowed;
    int          count;
    longint      best;
    longint      runner;
    int          hyp;
    int          verify_index;
    bit [26:0]   table_s[Periods];
  } chan_model_t;

  chan_model_t model[NumChannels];

  function automatic longint sat16(longint value, int shift);
    longint shifted;
    shifted = value >>> shift;
    if (shifted > 32767) return 32767;
    if (shifted < -32768) return -32768;
    return shifted;
  endfunction

  function automatic longint metric(iq_t sum);
    longint i;
    longint q;
    i = sat16(longint'(sum.i), int'(iq_shift));
    q = sat16(longint'(sum.q), int'(iq_shift));
    return i * i + q * q;
  endfunction

  function automatic void model_clear(int c, chan_mode_e mode, bit hold, bit [26:0] reset_state);
    /*verilator no_inline_task*/
    model[c].phase = HoIdle;
    model[c].pass = 0;
    model[c].allowed = (mode == ModeCm) && !hold;
    model[c].count = 0;
    model[c].best = 0;
    model[c].runner = 0;
    model[c].hyp = 0;
    model[c].verify_index = 0;
    model[c].table_s[0] = reset_state;
    for (int j = 1; j < Periods; j++) begin
      model[c].table_s[j] = mat_vec(model[c].table_s[j-1]);
    end
  endfunction

  function automatic void model_start(int c, bit pass, int e, ref ho_out_t out);
    /*verilator no_inline_task*/
    model[c].phase = HoSearch;
    model[c].pass = pass;
    model[c].count = 0;
    model[c].best = 0;
    model[c].runner = 0;
    model[c].hyp = 0;
    out.mode_valid = 1;
    out.mode = ModeClSearch;
    out.load_valid = 1;
    out.cl_load.valid = 4'b1111;
    out.cl_load.period = period_count_t'(e);
    for (int a = 0; a < 4; a++) begin
      out.cl_load.state[a] = model[c].table_s[a];
    end
  endfunction

  function automatic ho_out_t model_dump(ho_in_t d);
    /*verilator no_inline_task*/
    ho_out_t out;
    int c;
    int e;
    longint m[4];
    longint p;
    bit lock_good;
    c = int'(d.chan);
    out = '0;
    out.chan = d.chan;
    if (c < NumL1Channels) begin
      return out;
    end
    e = (int'(d.period) + 1) % Periods;
    for (int a = 0; a < 4; a++) begin
      m[a] = metric(d.arms[a]);
    end
    p = metric(d.prompt);
    lock_good = d.code_lock && d.state == LockPll;
    case (model[c].phase)
      HoIdle: begin
        if (cfg.enable && model[c].allowed && d.mode == ModeCm && lock_good) begin
          model_start(c, model[c].pass, e, out);
        end
      end
      HoSearch: begin
        if (!lock_good) begin
          model[c].phase = HoIdle;
          out.mode_valid = 1;
          out.mode = ModeCm;
          out.load_valid = 1;
        end else begin
          int j;
          j = model[c].count;
          if (j >= 1) begin
            for (int a = 0; a < 4; a++) begin
              int h;
              h = 4 * (j - 1) + a;
              if (h < Periods) begin
                if (m[a] > model[c].best) begin
                  model[c].runner = model[c].best;
                  model[c].best = m[a];
                  model[c].hyp = h;
                end else if (m[a] > model[c].runner) begin
                  model[c].runner = m[a];
                end
              end
            end
          end
          if (j <= 17) begin
            int k;
            k = j + 1;
            out.load_valid = 1;
            out.cl_load.period = period_count_t'(e);
            for (int a = 0; a < 4; a++) begin
              if (4 * k + a < Periods) begin
                out.cl_load.valid[a] = 1'b1;
                out.cl_load.state[a] = model[c].table_s[(5*k+a)%Periods];
              end
            end
            model[c].count++;
          end else if (j == 18) begin
            out.load_valid = 1;
            out.cl_load.period = period_count_t'(e);
            model[c].count++;
          end else begin
            model[c].phase = HoVerify;
            model[c].count = 0;
            model[c].verify_index = (model[c].hyp + 20) % Periods;
            out.mode_valid = 1;
            out.mode = ModeClVerify;
            out.load_valid = 1;
            out.cl_load.valid = 4'b0001;
            out.cl_load.period = period_count_t'(e);
            out.cl_load.state[0] = model[c].table_s[model[c].verify_index];
          end
        end
      end
      HoVerify: begin
        if (!lock_good) begin
          model[c].phase = HoIdle;
          out.mode_valid = 1;
          out.mode = ModeCm;
          out.load_valid = 1;
        end else begin
          int i;
          bit pass;
          i = model[c].count;
          pass = (m[0] >= (p >> cfg.cm_shift)) && ((m[0] >> cfg.runner_shift) >= model[c].runner);
          if (i >= 1 && !pass) begin
            if (model[c].pass) begin
              model[c].phase = HoFailed;
              out.mode_valid = 1;
              out.mode = ModeCm;
              out.load_valid = 1;
            end else begin
              model_start(c, 1, e, out);
            end
          end else if (i >= 1 && i == int'(cfg.verify_periods)) begin
            int t;
            t = (model[c].verify_index + 1) % Periods;
            model[c].verify_index = t;
            model[c].phase = HoTakeover;
            out.step_valid = 1;
            out.period_adj = period_count_t'((t - e + Periods) % Periods);
            out.load_valid = 1;
            out.take = 1;
            out.cl_load.period = period_count_t'(t);
            out.cl_load.state[0] = model[c].table_s[t];
          end else begin
            model[c].verify_index = (model[c].verify_index + 1) % Periods;
            model[c].count++;
            out.load_valid = 1;
            out.cl_load.valid = 4'b0001;
            out.cl_load.period = period_count_t'(e);
            out.cl_load.state[0] = model[c].table_s[model[c].verify_index];
          end
        end
      end
      HoTakeover: begin
        model[c].phase = HoTrack;
        model[c].count = 0;
        out.mode_valid = 1;
        out.mode = ModeCl;
      end
      HoTrack: begin
        if (model[c].count == 0) begin
          model[c].count = 1;
          out.load_valid = 1;
          if (d.prompt.i < 0) begin
            out.step_valid = 1;
            out.carr_step = 32'h8000_0000;
          end
        end
      end
      default: ;
    endcase
    out.status = '{phase: model[c].phase, pass: model[c].pass, hyp: hyp_t'(model[c].hyp)};
    return out;
  endfunction

  // synthetic signal per l2 channel
  typedef struct {
    chan_mode_e mode;
    int         period;
    int         true_h;
    int         search_h;
    bit         verify_true;
    bit         code_lock;
    bit         pll;
    bit         negative;
    int         epoch;
    int         e0;
    int         search_peak;
    cl_load_t   pend;
    cl_load_t   active;
    cl_load_t   reported;
    bit [74:0]  covered;
    int         adj_pending;
  } signal_t;

  signal_t sig[NumChannels];

  function automatic int index_of(int c, bit [26:0] state);
    /*verilator no_inline_task*/
    for (int j = 0; j < Periods; j++) begin
      if (model[c].table_s[j] == state) return j;
    end
    return -1;
  endfunction

  function automatic logic signed [31:0] noise(int amplitude);
    return $signed(32'($urandom_range(2 * amplitude)) - 32'(amplitude));
  endfunction

  // the received cl phase at the epoch that starts the current period is (true_h + n) mod 75 for
  // n periods after e0, so an arm whose loaded index matches it sees the signal
  function automatic ho_in_t make_dump(int c);
    /*verilator no_inline_task*/
    ho_in_t d;
    int n;
    int level;
    d = '0;
    d.chan = channel_t'(c);
    d.mode = sig[c].mode;
    d.period = period_count_t'(sig[c].period);
    d.code_lock = sig[c].code_lock;
    d.state = sig[c].pll ? LockPll : LockFll;
    level = 1 << 20;
    d.prompt.i = sig[c].negative ? -level : level;
    d.prompt.q = noise(1 << 14);
    n = sig[c].epoch - 1 - sig[c].e0;
    for (int a = 0; a < 4; a++) begin
      d.arms[a].i = noise(1 << 15);
      d.arms[a].q = noise(1 << 15);
      if (sig[c].reported.valid[a]) begin
        int j;
        int h;
        j = index_of(c, sig[c].reported.state[a]);
        h = (j - n + 10 * Periods) % Periods;
        if ((sig[c].mode == ModeClSearch && h == sig[c].search_h)
            || (sig[c].mode == ModeClVerify && h == sig[c].true_h && sig[c].verify_true)) begin
          d.arms[a].i = (sig[c].negative ? -level : level) * 9 / 10;
        end
      end
    end
    return d;
  endfunction

  // one dump through the dut against the model
  task automatic send_dump(int c);
    ho_in_t d;
    ho_out_t want;
    int latency;
    d = make_dump(c);
    want = model_dump(d);
    @(negedge clk);
    in_valid = 1'b1;
    in_data  = d;
    do @(posedge clk); while (!in_ready);
    @(negedge clk);
    in_valid = 1'b0;
    latency = 0;
    while (!out_valid) begin
      @(negedge clk);
      latency++;
      if (latency > MaxLatency) begin
        fail($sformatf("chan %0d: no result within %0d cycles", c, MaxLatency));
        return;
      end
    end
    checked++;
    if (c >= NumL1Channels) begin
      l2_dumps++;
      if (latency > 16) begin
        long_dumps++;
      end
      if (latency > worst_latency) begin
        worst_latency = latency;
      end
    end
    if (out_data !== want) begin
      fail($sformatf("chan %0d epoch %0d: result %p, want %p", c, sig[c].epoch, out_data, want));
    end
    if (c >= NumL1Channels && status[c-NumL1Channels] !== want.status) begin
      @(negedge clk);
      if (status[c-NumL1Channels] !== want.status) begin
        fail($sformatf("chan %0d: status %p, want %p", c, status[c-NumL1Channels], want.status));
      end
    end
    apply(c, want);
  endtask

  // what the correlator and back end do with the changes before the next dump
  task automatic apply(int c, ho_out_t changes);
    int next_period;
    if (c < NumL1Channels) return;
    if (changes.mode_valid) begin
      if (changes.mode == ModeClSearch && sig[c].mode != ModeClSearch) begin
        sig[c].e0 = sig[c].epoch + 1;
        sig[c].covered = '0;
      end
      sig[c].mode = changes.mode;
    end
    if (changes.step_valid) begin
      sig[c].adj_pending = int'(changes.period_adj);
      if (changes.carr_step[31]) begin
        sig[c].negative = !sig[c].negative;
      end
    end
    next_period = (sig[c].period + 1 + sig[c].adj_pending) % Periods;
    if (changes.load_valid) begin
      sig[c].pend = changes.cl_load;
      if (changes.cl_load.valid != '0 && int'(changes.cl_load.period) != next_period) begin
        fail($sformatf("chan %0d: load for period %0d, next epoch has %0d", c,
                       changes.cl_load.period, next_period));
      end
      if (sig[c].mode == ModeClSearch) begin
        for (int a = 0; a < 4; a++) begin
          if (changes.cl_load.valid[a]) begin
            int n;
            int h;
            n = sig[c].epoch + 1 - sig[c].e0;
            h = (index_of(c, changes.cl_load.state[a]) - n + 10 * Periods) % Periods;
            if (h != 4 * n + a) begin
              fail($sformatf("chan %0d: arm %0d of period %0d tests %0d", c, a, n, h));
            end
            sig[c].covered[h] = 1'b1;
          end
        end
      end
    end
    if (changes.take) begin
      checked++;
      if (int'(changes.cl_load.period) != next_period) begin
        fail($sformatf("chan %0d: takeover into period %0d, next epoch has %0d", c,
                       changes.cl_load.period, next_period));
      end
      if (index_of(c, changes.cl_load.state[0]) != next_period
          || (next_period - sig[c].true_h - (sig[c].epoch + 1 - sig[c].e0) + 10 * Periods)
          % Periods != 0) begin
        fail($sformatf("chan %0d: takeover state of index %0d, true cl period %0d", c,
                       index_of(c, changes.cl_load.state[0]),
                       (sig[c].true_h + sig[c].epoch + 1 - sig[c].e0) % Periods));
      end
    end

    // the next epoch loads the arms when the period matches
    sig[c].reported = sig[c].active;
    sig[c].active = '0;
    if (sig[c].pend.valid != '0 && int'(sig[c].pend.period) == next_period) begin
      sig[c].active = sig[c].pend;
    end
    sig[c].epoch++;
    sig[c].period = next_period;
    sig[c].adj_pending = 0;
  endtask

  task automatic clear(int c, chan_mode_e mode, bit hold);
    bit [26:0] reset_state;
    reset_state = 27'($urandom()) | 27'd1;
    @(negedge clk);
    clear_valid = 1'b1;
    clear_chan = channel_t'(c);
    clear_mode = mode;
    clear_hold = hold;
    clear_reset = reset_state;
    @(negedge clk);
    clear_valid = 1'b0;
    model_clear(c, mode, hold, reset_state);
    sig[c] = '{
        mode: mode,
        period: $urandom_range(Periods - 1),
        true_h: $urandom_range(Periods - 1),
        search_h: 0,
        verify_true: 1'b1,
        code_lock: 1'b1,
        pll: 1'b1,
        negative: $urandom_range(1),
        epoch: 0,
        e0: 0,
        search_peak: 0,
        pend: '0,
        active: '0,
        reported: '0,
        covered: '0,
        adj_pending: 0
    };
    sig[c].search_h = sig[c].true_h;
  endtask

  task automatic run_dumps(int c, int count);
    repeat (count) send_dump(c);
  endtask

  task automatic expect_phase(int c, ho_phase_e phase, string what);
    checked++;
    if (model[c].phase != phase) begin
      fail($sformatf("%s: bench model of chan %0d in %s, want %s", what, c, model[c].phase.name(),
                     phase.name()));
    end
    if (status[c-NumL1Channels].phase != phase) begin
      fail($sformatf("%s: chan %0d status %0d, want %s", what, c, status[c-NumL1Channels].phase,
                     phase.name()));
    end
  endtask

  // a full pass: 1 start dump, 20 search dumps, 1 unscored verify dump, V scored ones
  localparam int unsigned PassDumps = 1 + 20 + 1;

  task automatic check_coverage(int c);
    checked++;
    if (sig[c].covered != '1) begin
      fail($sformatf("chan %0d: search covered %b", c, sig[c].covered));
    end
  endtask

  task automatic test_success(int c, int h);
    clear(c, ModeCm, 1'b0);
    if (h >= 0) begin
      sig[c].true_h = h;
      sig[c].search_h = h;
    end
    sig[c].pll = 1'b0;
    run_dumps(c, 3);
    expect_phase(c, HoIdle, "before phase lock");
    sig[c].pll = 1'b1;
    run_dumps(c, PassDumps - 1);
    check_coverage(c);
    expect_phase(c, HoVerify, "after search");
    run_dumps(c, int'(cfg.verify_periods) + 1);
    expect_phase(c, HoTakeover, "after verification");
    run_dumps(c, 1);
    expect_phase(c, HoTrack, "after takeover");
    if (sig[c].mode != ModeCl) fail($sformatf("chan %0d not in cl mode", c));
    run_dumps(c, 3);
    checked++;
    if (sig[c].negative) fail($sformatf("chan %0d: carrier left half a cycle off", c));
    if (status[c-NumL1Channels].hyp != hyp_t'(sig[c].true_h)) begin
      fail($sformatf("chan %0d: hypothesis %0d, planted %0d", c, status[c-NumL1Channels].hyp,
                     sig[c].true_h));
    end
  endtask

  task automatic test_second_pass(int c, bit second_good);
    clear(c, ModeCm, 1'b0);
    sig[c].verify_true = 1'b0;
    sig[c].search_h = (sig[c].true_h + 1 + $urandom_range(Periods - 2)) % Periods;
    run_dumps(c, PassDumps);
    expect_phase(c, HoVerify, "first search");
    run_dumps(c, 1);
    expect_phase(c, HoSearch, "first verification failed");
    checked++;
    if (!status[c-NumL1Channels].pass) fail($sformatf("chan %0d: second pass not shown", c));
    sig[c].search_h = sig[c].true_h;
    sig[c].verify_true = second_good;
    run_dumps(c, PassDumps - 1);
    check_coverage(c);
    expect_phase(c, HoVerify, "second search");
    if (second_good) begin
      run_dumps(c, int'(cfg.verify_periods) + 2);
      expect_phase(c, HoTrack, "second pass taken over");
    end else begin
      run_dumps(c, 2);
      expect_phase(c, HoFailed, "second verification failed");
      checked++;
      if (sig[c].mode != ModeCm) fail($sformatf("chan %0d: failed pass left mode %s", c,
                                                sig[c].mode.name()));
      run_dumps(c, 30);
      expect_phase(c, HoFailed, "failed channel stays");
    end
  endtask

  task automatic test_abort(int c);
    clear(c, ModeCm, 1'b0);
    run_dumps(c, 8);
    expect_phase(c, HoSearch, "search running");
    sig[c].code_lock = 1'b0;
    run_dumps(c, 1);
    expect_phase(c, HoIdle, "code lock lost");
    run_dumps(c, 3);
    sig[c].code_lock = 1'b1;
    run_dumps(c, PassDumps);
    expect_phase(c, HoVerify, "restarted search");
    sig[c].pll = 1'b0;
    run_dumps(c, 1);
    expect_phase(c, HoIdle, "phase lock lost in verification");
  endtask

  task automatic test_not_allowed();
    cfg.enable = 1'b0;
    clear(21, ModeCm, 1'b0);
    run_dumps(21, 5);
    expect_phase(21, HoIdle, "disabled");
    cfg.enable = 1'b1;
    clear(22, ModeCm, 1'b1);
    run_dumps(22, 5);
    expect_phase(22, HoIdle, "held");
    clear(23, ModeCl, 1'b0);
    run_dumps(23, 5);
    expect_phase(23, HoIdle, "installed in cl");
    clear(5, ModeCa, 1'b0);
    run_dumps(5, 3);
  endtask

  // two l2 channels and an l1 channel share the sequencer dump by dump
  task automatic test_interleaved();
    clear(20, ModeCm, 1'b0);
    clear(39, ModeCm, 1'b0);
    clear(7, ModeCa, 1'b0);
    for (int k = 0; k < PassDumps + int'(cfg.verify_periods) + 4; k++) begin
      send_dump(20);
      send_dump(7);
      send_dump(39);
    end
    expect_phase(20, HoTrack, "interleaved chan 20");
    expect_phase(39, HoTrack, "interleaved chan 39");
  endtask

  // the jump rows against 10230 lfsr steps, once
  task automatic check_rows();
    bit [26:0] state;
    bit [26:0] jumped;
    state = 27'($urandom()) | 27'd1;
    jumped = mat_vec(state);
    repeat (CmLength) state = lfsr_step(state);
    checked++;
    if (jumped != state) fail("jump rows do not match 10230 lfsr steps");
  endtask

  initial begin
    string cases_dir;
    lfsr_state_t file_rows[LfsrW];
    if (!$value$plusargs("test=%s", test_name)) test_name = "success";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    void'($urandom(seed));
    $readmemh({cases_dir, "/code_cl_jump_rows.hex"}, file_rows);
    for (int r = 0; r < 27; r++) begin
      rows[r] = file_rows[r];
      jump_rows[r] = file_rows[r];
    end

    cfg = '{enable: 1'b1, verify_periods: 4'd4, cm_shift: 4'd1, runner_shift: 4'd2};
    iq_shift = 5'd8;
    in_valid = 1'b0;
    in_data = '0;
    clear_valid = 1'b0;
    clear_chan = '0;
    clear_mode = ModeOff;
    clear_hold = 1'b0;
    clear_reset = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check_rows();
    case (test_name)
      "success": begin
        test_success(24, -1);
        cfg.verify_periods = 4'd1;
        test_success(30, -1);
        cfg.verify_periods = 4'd15;
        test_success(31, -1);
      end
      "rollover": begin
        test_success(20, 0);
        test_success(21, 54);
        test_success(22, 55);
        test_success(23, 74);
        cfg.verify_periods = 4'd3;
        test_success(24, 51);
      end
      "second_pass": test_second_pass(33, 1'b1);
      "failed": test_second_pass(34, 1'b0);
      "abort": test_abort(35);
      "not_allowed": test_not_allowed();
      "interleaved": test_interleaved();
      default: fail({"unknown test ", test_name});
    endcase

    if (errors == 0 && checked > 0) begin
      $display("L2 dumps: %0d, longest %0d cycles from acceptance to result, %0d over 16 cycles",
               l2_dumps, worst_latency, long_dumps);
      $display("TEST PASSED tb_handover %s seed %0d, %0d checks", test_name, seed, checked);
    end else begin
      $display("TEST FAILED tb_handover %s seed %0d, %0d errors", test_name, seed, errors);
    end
    $finish;
  end

endmodule
