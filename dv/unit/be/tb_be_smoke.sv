`include "hwk_assert.svh"

module tb_be_smoke;
  import hwk_pkg::*;

  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned NumRounds = 400;
  localparam logic [15:0] L2IfRateAddr = 16'h0900;
  localparam longint AidScaleL1 = 2788940;
  localparam longint AidScaleL2 = 3579139;

  logic clk;
  logic rst_n = 1'b1;
  int unsigned seed;
  longint unsigned cycle;
  bit check_loops;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(string reason);
    $display("TEST FAILED %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endtask

  // dut
  carr_rate_t l1_if_rate;
  logic be_valid;
  logic be_ready;
  be_entry_t be_entry;
  acc_t be_acc;
  logic ctl_rd_valid;
  logic ctl_rd_ready;
  channel_t ctl_rd_chan;
  logic ctl_rd_rsp_valid;
  ctl_ctx_t ctl_rd_rsp;
  logic ctl_wr_valid;
  logic ctl_wr_ready;
  ctl_write_t ctl_wr;
  logic release_valid;
  channel_t release_chan;
  logic be_idle;
  logic install_done;
  logic install_valid;
  logic install_ready;
  install_t install;
  logic fields_valid;
  epoch_fields_t fields;
  logic marker_valid;
  block_t marker_block;
  logic irq_slip;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  hwk_be_top u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .l1_if_rate_i      (l1_if_rate),
      .jump_row_i        ('0),
      .be_valid_i        (be_valid),
      .be_ready_o        (be_ready),
      .be_entry_i        (be_entry),
      .be_acc_i          (be_acc),
      .ctl_rd_valid_o    (ctl_rd_valid),
      .ctl_rd_ready_i    (ctl_rd_ready),
      .ctl_rd_chan_o     (ctl_rd_chan),
      .ctl_rd_rsp_valid_i(ctl_rd_rsp_valid),
      .ctl_rd_rsp_i      (ctl_rd_rsp),
      .ctl_wr_valid_o    (ctl_wr_valid),
      .ctl_wr_ready_i    (ctl_wr_ready),
      .ctl_wr_o          (ctl_wr),
      .release_valid_o   (release_valid),
      .release_chan_o    (release_chan),
      .be_idle_o         (be_idle),
      .install_done_o    (install_done),
      .install_valid_i   (install_valid),
      .install_ready_o   (install_ready),
      .install_i         (install),
      .fields_valid_o    (fields_valid),
      .fields_o          (fields),
      .marker_valid_o    (marker_valid),
      .marker_block_o    (marker_block),
      .irq_slip_o        (irq_slip),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp)
  );

  // reference arithmetic, written from the tracking document
  class be_ref;
    static function longint floor_div(longint a, longint b);
      longint q;
      q = a / b;
      if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
      return q;
    endfunction

    static function void aid_split(longint d1, output longint q, output longint r);
      q = floor_div(60 * d1, 77);
      r = 60 * d1 - 77 * q;
    endfunction

    static function longint aid_gain(longint d, bit l2);
      longint product;
      product = d * (l2 ? AidScaleL2 : AidScaleL1);
      return product >>> 32;
    endfunction

    static function longint wrap32(longint v);
      return longint'(int'(v));
    endfunction

    static function longint wrap48(longint v);
      return (v <<< 16) >>> 16;
    endfunction

    static function longint code_sat(longint v);
      if (v > 64'sd536870912) return 64'sd536870912;
      if (v < 64'sd134217728) return 64'sd134217728;
      return v;
    endfunction

    static function longint sat32(longint v);
      if (v > 64'sd2147483647) return 64'sd2147483647;
      if (v < -64'sd2147483648) return -64'sd2147483648;
      return v;
    endfunction

    static function longint term(logic [31:0] coef, longint x);
      longint c;
      c = longint'(signed'(coef[15:0]));
      return ((c * x) <<< 16) >>> coef[20:16];
    endfunction

    static function void cordic(longint x, longint y, output longint angle, output longint mag);
      longint table_value[16] = '{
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
      longint z;
      longint xn;
      if (x < 0) begin
        x = -4 * x;
        y = -4 * y;
        z = 1 << 23;
      end else begin
        x = 4 * x;
        y = 4 * y;
        z = 0;
      end
      for (int i = 0; i < 16; i++) begin
        if (y >= 0) begin
          xn = x + (y >>> i);
          y  = y - (x >>> i);
          z  = z + table_value[i];
        end else begin
          xn = x - (y >>> i);
          y  = y + (x >>> i);
          z  = z - table_value[i];
        end
        x = xn;
      end
      z = (z + 128) & 64'hFF_FFFF;
      angle = longint'(signed'(16'(z >> 8)));
      mag = x;
    endfunction

    static function longint ratio(longint e, longint l);
      longint q;
      if (e + l == 0) return 0;
      q = (((e >= l) ? e - l : l - e) <<< 15) / (e + l);
      if (q > 32767) q = 32767;
      return (e >= l) ? q : -q;
    endfunction

    static function int bitlen(longint m);
      int n;
      n = 0;
      while (m != 0) begin
        m = m >> 1;
        n++;
      end
      return n;
    endfunction

    // discriminators of one dump, as the tracking document defines them
    static function void disc(bit costas, iq_t p, iq_t e, iq_t l, bit prev_valid, iq_t prev,
                              output longint ep, output longint ec, output longint ef);
      longint x;
      longint y;
      longint mag_e;
      longint mag_l;
      longint unused;
      longint m;
      longint s;
      longint a;
      longint b;
      longint u;
      longint v;
      longint dot_prod;
      longint cross_prod;
      x = longint'(p.i);
      y = longint'(p.q);
      if (costas && x < 0) begin
        x = -x;
        y = -y;
      end
      cordic(x, y, ep, unused);
      cordic(longint'(e.i), longint'(e.q), unused, mag_e);
      cordic(longint'(l.i), longint'(l.q), unused, mag_l);
      ec = ratio(mag_e, mag_l);
      m  = 0;
      for (int k = 0; k < 4; k++) begin
        longint w;
        case (k)
          0: w = longint'(prev.i);
          1: w = longint'(prev.q);
          2: w = longint'(p.i);
          default: w = longint'(p.q);
        endcase
        if (w < 0) w = -w;
        if (w > m) m = w;
      end
      s = bitlen(m) - 15;
      if (s < 0) s = 0;
      a = longint'(prev.i) >>> s;
      b = longint'(prev.q) >>> s;
      u = longint'(p.i) >>> s;
      v = longint'(p.q) >>> s;
      dot_prod = a * u + b * v;
      cross_prod = a * v - b * u;
      if (costas && dot_prod < 0) begin
        dot_prod   = -dot_prod;
        cross_prod = -cross_prod;
      end
      cordic(dot_prod, cross_prod, ef, unused);
      if (!prev_valid) ef = 0;
    endfunction

    static function ctl_ctx_t apply(ctl_ctx_t x, block_tag_t eff);
      nco_rates_t newest;
      newest = x.pend_valid ? x.pend : x.cur;
      if (x.pend_valid && x.pend_block != eff) x.cur = x.pend;
      x.pend = newest;
      x.pend_valid = 1'b1;
      x.pend_block = eff;
      return x;
    endfunction
  endclass

  // one expected control write
  typedef struct {
    bit         own;
    block_tag_t eff;
    bit         set_rates;
    bit         set_carr;
    carr_rate_t carr_rate;
    code_rate_t code_rate;
    bit         set_aid;
    bit         aid_en;
    carr_rate_t aid_q;
    aid_rem_t   aid_r;
    bit         step;
    bit         keep_step;
    int         src;
  } exp_write_t;

  // scheduler model
  ctl_ctx_t ctx[NumChannels];
  generation_t gen[NumChannels];
  int count[NumChannels];
  bit active[NumChannels];
  bit hold[NumChannels];
  chan_mode_e mode[NumChannels];
  carr_rate_t own_rate[NumChannels];
  longint own_z[NumChannels];
  bit aid_want[NumChannels];
  bit aid_on[NumChannels];
  longint aid_q[NumChannels];
  longint aid_r[NumChannels];
  int unsigned dumps_seen[NumChannels];
  chan_mode_e mode_change[int];
  bit ho_mode;
  int unsigned num_search_fields;
  iq_t last_prompt[NumChannels];
  exp_write_t exp_writes[NumChannels][$];
  epoch_fields_t exp_fields[$];
  block_t exp_markers[$];
  int unsigned exp_marker_fields[$];
  int unsigned num_tokens;
  int dump_id[NumChannels];
  longint st_a[NumChannels];
  longint st_w[NumChannels];
  longint st_z[NumChannels];
  int unsigned nlock[NumChannels];
  longint nlen[NumChannels];
  bit prev_valid_b[NumChannels];
  iq_t prev_b[NumChannels];
  logic [1:0] coef_set_b[NumChannels];
  logic [31:0] coefs[8][7];
  bit random_coefs;
  bit fast_ctl;
  int next_dump_id;

  function automatic bit pending_from(channel_t c, int src);
    foreach (exp_writes[c][k]) begin
      if (exp_writes[c][k].src == src) return 1'b1;
    end
    return 1'b0;
  endfunction
  carr_rate_t l2_if;
  int unsigned num_writes;
  int unsigned num_releases;
  int unsigned num_fields;

  // control-context read port
  ctl_ctx_t rd_pipe[$];
  int unsigned rd_due[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_rd_rsp_valid <= 1'b0;
      ctl_rd_rsp <= '0;
      ctl_rd_ready <= 1'b0;
      ctl_wr_ready <= 1'b0;
      rd_pipe.delete();
      rd_due.delete();
    end else begin
      ctl_rd_ready <= fast_ctl || ($urandom_range(0, 3) != 0);
      ctl_wr_ready <= fast_ctl || ($urandom_range(0, 3) != 0);
      if (ctl_rd_valid && ctl_rd_ready) begin
        rd_pipe.push_back(ctx[ctl_rd_chan]);
        rd_due.push_back(32'(cycle) + (fast_ctl ? 1 : $urandom_range(1, 4)));
      end
      ctl_rd_rsp_valid <= 1'b0;
      if (rd_due.size() > 0 && rd_due[0] <= 32'(cycle)) begin
        ctl_rd_rsp_valid <= 1'b1;
        ctl_rd_rsp <= rd_pipe.pop_front();
        void'(rd_due.pop_front());
      end
    end
  end

  // control writes against the expected updates
  always @(posedge clk) begin
    if (rst_n && ctl_wr_valid && ctl_wr_ready) begin
      exp_write_t e;
      ctl_ctx_t   want;
      channel_t   c;
      c = ctl_wr.chan;
      num_writes++;
      if ($test$plusargs("trace"))
        $display("%0d write chan %0d expected %0d", cycle, c, exp_writes[c].size());
      if (ctl_wr.gen != gen[c]) fail($sformatf("stale write to channel %0d", c));
      if (exp_writes[c].size() == 0) fail($sformatf("unexpected write to channel %0d", c));
      e = exp_writes[c].pop_front();
      if (hold[c] && e.set_rates) fail($sformatf("loop update of held channel %0d", c));
      want = be_ref::apply(ctx[c], e.eff);
      if (e.set_rates || e.set_carr) begin
        want.pend.carr_rate = e.carr_rate;
      end
      if (e.set_rates) begin
        want.pend.code_rate = e.code_rate;
      end
      if (e.set_aid) begin
        want.pend.aid_en = e.aid_en;
        want.pend.aid_q  = e.aid_q;
        want.pend.aid_r  = e.aid_r;
      end
      if (e.own && mode_change.exists(e.src)) want.mode = mode_change[e.src];
      if (e.step) begin
        want.pend.int_len = 5'd20;
        want.step = '{valid: 1'b1, block: e.eff, carr_step: '0, period_adj: 7'd3};
      end else if (!e.keep_step) begin
        want.step.valid = 1'b0;
      end
      if (check_loops && (ctl_wr.ctl != want)) begin
        $display("channel %0d got  %p", c, ctl_wr.ctl);
        $display("channel %0d want %p", c, want);
        fail($sformatf("control write mismatch on channel %0d", c));
      end
      ctx[c] = ctl_wr.ctl;
    end
  end

  // releases, fields and markers
  always @(posedge clk) begin
    if (rst_n && release_valid) begin
      channel_t c;
      c = release_chan;
      num_releases++;
      if ($test$plusargs("trace")) $display("%0d release chan %0d", cycle, c);
      if (count[c] <= 0) fail($sformatf("release of channel %0d with nothing in flight", c));
      if (check_loops && pending_from(c, dump_id[c]))
        fail($sformatf("release of %0d before its writes", c));
      count[c]--;
      if (c < NumL1Channels) begin
        if (check_loops && pending_from(c + 20, dump_id[c]))
          fail($sformatf("release of %0d before aiding write", c));
        count[c+20]--;
      end
    end
    if (rst_n && fields_valid) begin
      epoch_fields_t e;
      num_fields++;
      if (exp_fields.size() == 0) fail("unexpected epoch fields");
      e = exp_fields.pop_front();
      if (fields.chan != e.chan || fields.gen != e.gen || fields.mode != e.mode
          || fields.prompt != e.prompt) begin
        fail($sformatf("fields of channel %0d: got %p want %p", e.chan, fields, e));
      end
      if (fields.mode == ModeClSearch) num_search_fields++;
      if (check_loops && fields.cn0 == '0 && e.prompt != '0) fail("no c/n0 in fields");
    end
    if (rst_n && marker_valid) begin
      if (exp_markers.size() == 0) fail("unexpected marker");
      if (marker_block != exp_markers.pop_front()) fail("marker block");
      if (num_fields != exp_marker_fields.pop_front()) fail("marker ahead of fields");
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
  end

  // register access
  task automatic reg_access(bit write, logic [15:0] addr, logic [31:0] data,
                            output logic [31:0] rdata, output bit error);
    int unsigned wait_cycles;
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: write, addr: addr, wdata: data, wstrb: 4'hF};
    @(negedge clk);
    reg_req = '0;
    wait_cycles = 0;
    while (!reg_rsp.ready) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 50) fail($sformatf("no register answer at 0x%04h", addr));
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic reg_test();
    logic [31:0] rdata;
    logic [31:0] values[56];
    bit error;
    for (int k = 0; k < 56; k++) begin
      values[k] = $urandom() & 32'h001F_FFFF;
      reg_access(1'b1, 16'h0800 + 16'((k / 7) * 32 + (k % 7) * 4), values[k], rdata, error);
      if (error) fail("coefficient write refused");
    end
    for (int k = 0; k < 56; k++) begin
      reg_access(1'b0, 16'h0800 + 16'((k / 7) * 32 + (k % 7) * 4), 0, rdata, error);
      if (error || rdata != values[k])
        fail($sformatf("coefficient %0d read back 0x%08h", k, rdata));
    end
    reg_access(1'b1, 16'h0800, 32'hFFFF_FFFF, rdata, error);
    reg_access(1'b0, 16'h0800, 0, rdata, error);
    if (rdata != 32'h001F_FFFF) fail("reserved coefficient bits");
    reg_access(1'b0, 16'h081C, 0, rdata, error);
    if (!error || rdata != 0) fail("hole at 0x081C");
    reg_access(1'b1, 16'h0B00, 1, rdata, error);
    if (!error) fail("hole at 0x0B00");
    reg_access(1'b0, 16'h0A04, 0, rdata, error);
    if (!$test$plusargs("real_lock") && (error || rdata != 32'hA5A5_0A04))
      fail("lock register not forwarded");
    reg_access(1'b1, L2IfRateAddr, 32'(l2_if), rdata, error);
    reg_access(1'b0, L2IfRateAddr, 0, rdata, error);
    if (rdata != 32'(l2_if)) fail("l2 if rate");
    program_regs();
  endtask

  // the l2 if rate and the coefficient sets the loops run with
  task automatic program_regs();
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, L2IfRateAddr, 32'(l2_if), rdata, error);
    for (int k = 0; k < 56; k++) begin
      logic [31:0] v;
      v = random_coefs ? ($urandom() & 32'h001F_FFFF) : 32'h0;
      if (random_coefs && $urandom_range(0, 3) != 0) v[20:16] = 5'($urandom_range(12, 31));
      coefs[k/7][k%7] = v;
      reg_access(1'b1, 16'h0800 + 16'((k / 7) * 32 + (k % 7) * 4), v, rdata, error);
    end
  endtask

  // install through the scheduler model
  task automatic do_install(channel_t c, chan_mode_e m, carr_rate_t rate, code_rate_t code, bit h,
                            bit aid, block_t start);
    ctl_ctx_t x;
    longint   q;
    longint   r;
    while (!be_idle || count[c] != 0 || (c < 20 && count[c+20] != 0)) @(negedge clk);
    x = '0;
    x.mode = m;
    x.hold = h;
    x.gen = gen[c] + 1'b1;
    x.cur.carr_rate = rate;
    x.cur.code_rate = code;
    x.cur.int_len = 5'd1;
    x.cur.aid_en = aid;
    x.step.block = 16'hFFFF;
    x.coef_set = 2'($urandom_range(0, 3));
    coef_set_b[c] = x.coef_set;
    gen[c] = x.gen;
    ctx[c] = x;
    active[c] = (m != ModeOff);
    hold[c] = h;
    mode[c] = m;
    own_rate[c] = rate;
    dumps_seen[c] = 0;
    last_prompt[c] = '0;

    // aiding of the pair, as the install table says
    if (c >= 20) begin
      aid_want[c] = aid && active[c];
      aid_on[c]   = 1'b0;
      if (aid && active[c]) begin
        if (active[c-20]) begin
          be_ref::aid_split(longint'(own_rate[c-20]) - longint'(l1_if_rate), q, r);
          aid_on[c] = 1'b1;
          aid_q[c]  = q;
          aid_r[c]  = r;
          exp_writes[c].push_back('{own: 1, eff: start[15:0], set_rates: 0, set_carr: 0,
                                  carr_rate: 0, code_rate: 0, set_aid: 1, aid_en: 1,
                                  aid_q: 32'(q), aid_r: 7'(r), step: 0, keep_step: 1, src: -1
                                  });
        end else begin
          exp_writes[c].push_back('{own: 1, eff: start[15:0], set_rates: 0, set_carr: 0,
                                  carr_rate: 0, code_rate: 0, set_aid: 1, aid_en: 0, aid_q: 0,
                                  aid_r: 0, step: 0, keep_step: 1, src: -1});
        end
      end
    end else if (active[c+20]) begin
      channel_t p;
      p = c + 20;
      if (active[c] && aid_want[p]) begin
        be_ref::aid_split(longint'(rate) - longint'(l1_if_rate), q, r);
        if (!aid_on[p]) begin
          longint w;
          w = be_ref::wrap48(st_w[p] - (q <<< 16) - be_ref::floor_div(65536 * r, 77));
          st_w[p] = w;
          own_rate[p] = carr_rate_t'(be_ref::wrap32(longint'(own_rate[p]) - q));
        end
        exp_writes[p].push_back('{own: 0, eff: start[15:0], set_rates: 0, set_carr: !aid_on[p],
                                carr_rate: own_rate[p], code_rate: 0, set_aid: 1, aid_en: 1,
                                aid_q: 32'(q), aid_r: 7'(r), step: 0, keep_step: 1, src: -1});
        aid_on[p] = 1'b1;
        aid_q[p]  = q;
        aid_r[p]  = r;
      end else if (!active[c] && aid_on[p]) begin
        longint w;
        w = be_ref::wrap48(st_w[p] + (aid_q[p] <<< 16) + be_ref::floor_div(65536 * aid_r[p], 77));
        st_w[p] = w;
        own_rate[p] = carr_rate_t'(be_ref::wrap32(longint'(own_rate[p]) + longint'(aid_q[p])));
        exp_writes[p].push_back('{own: 0, eff: start[15:0], set_rates: 0, set_carr: 1,
                                carr_rate: own_rate[p], code_rate: 0, set_aid: 1, aid_en: 0,
                                aid_q: 32'(aid_q[p]), aid_r: 7'(aid_r[p]), step: 0,
                                keep_step: 1, src: -1});
        aid_on[p] = 1'b0;
      end
    end

    begin
      longint d0;
      d0 = longint'(rate) - longint'((c >= 20) ? l2_if : l1_if_rate);
      if (c >= 20 && aid_on[c]) d0 = d0 + aid_q[c];
      own_z[c] =
          be_ref::wrap32(longint'(code) - longint'(32'h1000_0000) - be_ref::aid_gain(d0, c >= 20));
      st_a[c] = 0;
      st_w[c] = be_ref::wrap32(longint'(rate) - longint'((c >= 20) ? l2_if : l1_if_rate)) <<< 16;
      st_z[c] = own_z[c] <<< 16;
      nlock[c] = 0;
      nlen[c] = (c >= 20) ? 20 : 1;
      prev_valid_b[c] = 0;
    end
    @(negedge clk);
    install = '{chan: c, gen: x.gen, block: start[15:0], ctl: x};
    install_valid = 1'b1;
    while (!install_ready) @(negedge clk);
    @(negedge clk);
    install_valid = 1'b0;
    @(negedge clk);
    while (!be_idle) @(negedge clk);
    if (check_loops) begin
      for (int k = 0; k < NumChannels; k++) begin
        if (exp_writes[k].size() != 0) fail($sformatf("install of %0d left writes to %0d", c, k));
      end
    end
  endtask

  // the scheduler and the lock unit lose their state in a core reset too
  task automatic clear_model();
    for (int c = 0; c < NumChannels; c++) begin
      ctx[c] = '0;
      count[c] = 0;
      active[c] = 0;
      hold[c] = 0;
      mode[c] = ModeOff;
      aid_want[c] = 0;
      aid_on[c] = 0;
      last_prompt[c] = '0;
      exp_writes[c].delete();
    end
    exp_fields.delete();
    exp_markers.delete();
    exp_marker_fields.delete();
    num_tokens = 0;
    num_fields = 0;
  endtask

  // one entry from the correlator
  task automatic push_entry(be_entry_t e, acc_t a);
    @(negedge clk);
    be_entry = e;
    be_acc   = a;
    be_valid = 1'b1;
    while (!be_ready) @(negedge clk);
    @(negedge clk);
    be_valid = 1'b0;
    be_entry = '0;
    repeat ($urandom_range(0, 3)) @(negedge clk);
  endtask

  task automatic push_dump(channel_t c, block_t b);
    acc_t a;
    iq_t  p;
    for (int arm = 0; arm < NumArms; arm++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        a[arm][slot].i = $urandom();
        a[arm][slot].q = $urandom();
        if ($urandom_range(0, 2) == 0) begin
          a[arm][slot].i = a[arm][slot].i >>> $urandom_range(8, 24);
          a[arm][slot].q = a[arm][slot].q >>> $urandom_range(8, 24);
        end
      end
    end
    p = (mode[c] == ModeCl) ? a[ArmPrompt][SlotCl] : a[ArmPrompt][SlotCm];
    last_prompt[c] = p;
    dumps_seen[c]++;
    next_dump_id++;
    dump_id[c] = next_dump_id;
    count[c]++;
    if (c < 20) count[c+20]++;
    begin
      slot_e  s;
      longint ep;
      longint ec;
      longint ef;
      s = (mode[c] == ModeCl) ? SlotCl : SlotCm;
      be_ref::disc(mode[c] != ModeCl, p, a[ArmEarly][s], a[ArmLate][s], prev_valid_b[c], prev_b[c],
                   ep, ec, ef);
      prev_b[c] = p;
      prev_valid_b[c] = 1'b1;
      nlock[c]++;
      if (!hold[c]) begin
        longint d;
        longint g;
        longint n;
        longint ifr;
        longint t;
        longint rate;
        longint part;
        bit l2;
        bit align;
        logic [31:0] k[7];
        l2 = (c >= 20);
        align = (mode[c] == ModeCa) && (nlock[c] == 4);
        k = coefs[2*coef_set_b[c]+((nlock[c]>3)?1 : 0)];
        n = nlen[c];
        ifr = longint'(l2 ? l2_if : l1_if_rate);
        if (mode[c] == ModeClSearch || mode[c] == ModeClVerify) ec = 0;
        st_a[c] = be_ref::sat32(
            st_a[c] + be_ref::sat32(
                be_ref::term(k[2], n * ep)
            ) + be_ref::sat32(
                be_ref::term(k[4], ef))
        );
        st_w[c] = be_ref::wrap48(
            st_w[c] + be_ref::term(k[1], n * ep) + be_ref::term(k[3], ef) + n * st_a[c]);
        t = be_ref::wrap48(st_w[c] + be_ref::term(k[0], ep));
        rate = be_ref::wrap32(be_ref::wrap32(t >>> 16) + ifr);
        st_z[c] = be_ref::wrap48(st_z[c] + be_ref::term(k[6], n * ec));
        part = be_ref::wrap32(be_ref::wrap48(st_z[c] + be_ref::term(k[5], ec)) >>> 16);
        own_rate[c] = carr_rate_t'(rate);
        d = rate - ifr;
        if (l2 && aid_on[c]) d = d + aid_q[c];
        g = be_ref::aid_gain(d, l2);
        if (align) nlen[c] = 20;
        exp_writes[c].push_back(
            '{own: 1, eff: b[15:0] + 1'b1, set_rates: 1, set_carr: 0, carr_rate: own_rate[c],
            code_rate: code_rate_t'(be_ref::code_sat(longint'(32'h1000_0000) + g + part)),
            set_aid: 0, aid_en: 0, aid_q: 0, aid_r: 0, step: align, keep_step: 0,
            src: next_dump_id});
        if (!l2) begin
          longint q;
          longint r;
          be_ref::aid_split(rate - longint'(l1_if_rate), q, r);
          if (active[c+20] && aid_on[c+20]) begin
            aid_q[c+20] = be_ref::wrap32(q);
            aid_r[c+20] = r;
          end
        end
      end
    end
    if (!hold[c]) begin
      if (c < 20 && active[c+20] && aid_on[c+20]) begin
        exp_writes[c+20].push_back('{own: 0, eff: b[15:0] + 1'b1, set_rates: 0, set_carr: 0,
                                   carr_rate: 0, code_rate: 0, set_aid: 1, aid_en: 1,
                                   aid_q: 32'(aid_q[c+20]), aid_r: 7'(aid_r[c+20]), step: 0,
                                   keep_step: 1, src: next_dump_id});
      end
    end

    // the stand-in handover's change applies from the next dump
    if (ho_mode && c >= 20 && mode[c] == ModeCm && dumps_seen[c] == 3 && !hold[c]) begin
      mode_change[next_dump_id] = ModeClSearch;
      mode[c] = ModeClSearch;
    end

    push_entry(
        '{
            kind: EntryDump,
            chan: c,
            gen: gen[c],
            block: b,
            offset: 8'($urandom()),
            period: 7'($urandom_range(0, 19))
        },
        a);
  endtask

  task automatic push_token(channel_t c, block_t b);
    num_tokens++;
    exp_fields.push_back('{chan: c, gen: gen[c], mode: mode[c], prompt: last_prompt[c], lock: '0,
                           cn0: '0,
                            handover: '0});
    push_entry(
        '{
            kind: EntryEpoch,
            chan: c,
            gen: gen[c],
            block: b,
            offset: 8'($urandom()),
            period: '0
        },
        '0);
  endtask

  task automatic run_rounds(block_t first, int unsigned rounds);
    for (int unsigned k = 0; k < rounds; k++) begin
      block_t b;
      bit epoch;
      b = first + block_t'(k);
      epoch = ($urandom_range(0, 7) == 0);
      for (int c = 0; c < NumChannels; c++) begin
        if (!active[c]) continue;
        if (epoch && $urandom_range(0, 1) == 0) push_token(channel_t'(c), b);
        if (count[c] == 0 && $urandom_range(0, 2) == 0) begin
          push_dump(channel_t'(c), b);
          if (epoch && $urandom_range(0, 1) == 0) push_token(channel_t'(c), b);
        end
      end

      // entries of an older generation are released or dropped untouched
      if ($urandom_range(0, 9) == 0) begin
        channel_t c;
        c = channel_t'($urandom_range(0, NumChannels - 1));
        if (count[c] == 0 && (c >= 20 || count[c+20] == 0)) begin
          count[c]++;
          if (c < 20) count[c+20]++;
          next_dump_id++;
          dump_id[c] = next_dump_id;
          push_entry(
              '{
                  kind: EntryDump,
                  chan: c,
                  gen: gen[c] - 8'd1,
                  block: b,
                  offset: '0,
                  period: '0
              },
              '0);
        end
        push_entry(
            '{
                kind: EntryEpoch,
                chan: c,
                gen: gen[c] + 8'd3,
                block: b,
                offset: '0,
                period: '0
            },
            '0);
      end
      if (epoch) begin
        exp_markers.push_back(b);
        exp_marker_fields.push_back(num_tokens);
        push_entry('{kind: EntryMarker, chan: '0, gen: '0, block: b, offset: '0, period: '0},
                   '0);
      end
      repeat ($urandom_range(20, 200)) @(negedge clk);
    end
  endtask

  initial begin
    logic [31:0] rdata;
    bit error;

    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_loops = !$test$plusargs("no_loops");
    ho_mode = $test$plusargs("ho_mode");
    num_search_fields = 0;
    random_coefs = $test$plusargs("coefs");
    fast_ctl = $test$plusargs("fast_ctl");
    cycle = 0;
    next_dump_id = 0;
    num_tokens = 0;
    num_fields = 0;
    num_writes = 0;
    num_releases = 0;
    rst_n = 1'b0;
    be_valid = 1'b0;
    be_entry = '0;
    be_acc = '0;
    install_valid = 1'b0;
    install = '0;
    reg_req = '0;
    l1_if_rate = carr_rate_t'(32'd1_079_000_000 + $urandom_range(0, 1000));
    l2_if = carr_rate_t'(32'd1_080_000_000 + $urandom_range(0, 1000));
    for (int c = 0; c < NumChannels; c++) begin
      ctx[c] = '0;
      gen[c] = 8'($urandom());
      count[c] = 0;
      active[c] = 0;
      hold[c] = 0;
      mode[c] = ModeOff;
      aid_want[c] = 0;
      aid_on[c] = 0;
      last_prompt[c] = '0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    reg_test();

    // every channel dumps in one round, and the back end must keep up with one entry per slot
    if ($test$plusargs("burst")) begin
      longint unsigned start;
      longint unsigned spent;
      int unsigned burst_limit;
      if (!$value$plusargs("burst_limit=%d", burst_limit)) burst_limit = 32;
      for (int c = 0; c < NumChannels; c++) begin
        do_install(channel_t'(c), (c < 20) ? ModeCa : ModeCm,
                   carr_rate_t'(((c < 20) ? l1_if_rate : l2_if) + 32'(c * 1000)), 32'h1000_0000,
                   1'b0, c >= 20, 56'd50);
      end
      for (int k = 0; k < 4; k++) begin
        start = cycle;
        for (int c = 0; c < NumChannels; c++) push_dump(channel_t'(c), 56'd50 + 56'(k));
        while (!be_idle) @(negedge clk);
        spent = cycle - start;
        $display("burst of %0d dumps done in %0d cycles", NumChannels, spent);
        if (spent > burst_limit * NumChannels) begin
          fail($sformatf("back end slower than one dump per %0d cycles", burst_limit));
        end
      end
      for (int c = 0; c < NumChannels; c++) begin
        do_install(channel_t'(c), ModeOff, 0, 0, 1'b0, 1'b0, 56'd60);
      end
    end

    // channels with and without aiding and hold
    do_install(6'd20, ModeCm, carr_rate_t'(l2_if + 32'sd4000), 32'h1000_0100, 1'b0, 1'b1, 56'd100);
    do_install(6'd0, ModeCa, carr_rate_t'(l1_if_rate + 32'sd52000), 32'h1000_0040, 1'b0, 1'b0,
               56'd100);
    do_install(6'd1, ModeCa, carr_rate_t'(l1_if_rate - 32'sd81000), 32'h0FFF_FF00, 1'b1, 1'b0,
               56'd100);
    do_install(6'd21, ModeCm, carr_rate_t'(l2_if - 32'sd600), 32'h0FFF_FFF0, 1'b0, 1'b1, 56'd100);
    do_install(6'd22, ModeClSearch, carr_rate_t'(l2_if + 32'sd90), 32'h1000_0010, 1'b0, 1'b0,
               56'd100);
    do_install(6'd4, ModeCa, carr_rate_t'(l1_if_rate + 32'sd16000), 32'h1000_0000, 1'b0, 1'b0,
               56'd100);
    do_install(6'd24, ModeCm, carr_rate_t'(l2_if + 32'sd300), 32'h1000_0000, 1'b1, 1'b1, 56'd100);
    do_install(6'd5, ModeCa, carr_rate_t'(l1_if_rate + 32'sd7), 32'h1000_0000, 1'b0, 1'b0, 56'd100);
    do_install(6'd25, ModeCl, carr_rate_t'(l2_if + 32'sd9), 32'h1000_0000, 1'b0, 1'b0, 56'd100);
    do_install(6'd39, ModeCl, carr_rate_t'(l2_if - 32'sd9), 32'h1000_0000, 1'b1, 1'b0, 56'd100);
    run_rounds(56'd100, NumRounds / 2);

    // reassign the aiding l1 channel, then switch it off
    do_install(6'd0, ModeCa, carr_rate_t'(l1_if_rate - 32'sd33333), 32'h1000_0000, 1'b0, 1'b0,
               56'd100 + 56'(NumRounds));
    run_rounds(56'd100 + 56'(NumRounds), NumRounds / 4);
    do_install(6'd0, ModeOff, 0, 0, 1'b0, 1'b0, 56'd100 + 56'(2 * NumRounds));
    run_rounds(56'd100 + 56'(2 * NumRounds), NumRounds / 4);

    // reset with entries in flight, a register read in the first cycle after it, then a new start
    if ($test$plusargs("reset")) begin
      block_t b;
      b = 56'd100 + 56'(3 * NumRounds);
      for (int c = 0; c < NumChannels; c++) begin
        if (active[c] && count[c] == 0) push_dump(channel_t'(c), b);
        if (active[c]) push_token(channel_t'(c), b);
      end
      exp_markers.push_back(b);
      exp_marker_fields.push_back(num_tokens);
      push_entry('{kind: EntryMarker, chan: '0, gen: '0, block: b, offset: '0, period: '0},
                 '0);
      repeat ($urandom_range(0, 150)) @(negedge clk);
      rst_n = 1'b0;
      clear_model();
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      reg_access(1'b0, L2IfRateAddr, 0, rdata, error);
      if (error || rdata != 0) fail("register after reset");
      if (!be_idle || !be_ready) fail("not idle after reset");
      program_regs();
      do_install(6'd3, ModeCa, carr_rate_t'(l1_if_rate + 32'sd1200), 32'h1000_0000, 1'b0, 1'b0,
                 b + 56'd10);
      do_install(6'd23, ModeCm, carr_rate_t'(l2_if + 32'sd900), 32'h1000_0000, 1'b0, 1'b1,
                 b + 56'd10);
      do_install(6'd30, ModeCl, carr_rate_t'(l2_if - 32'sd70), 32'h1000_0000, 1'b0, 1'b0,
                 b + 56'd10);
      run_rounds(b + 56'd10, NumRounds / 4);
    end

    while (!be_idle) @(negedge clk);
    repeat (20) @(negedge clk);
    if (exp_fields.size() != 0 || exp_markers.size() != 0) fail("fields or markers missing");
    for (int c = 0; c < NumChannels; c++) begin
      if (count[c] != 0) fail($sformatf("channel %0d not released", c));
      if (check_loops && exp_writes[c].size() != 0) fail($sformatf("writes missing on %0d", c));
    end
    if (ho_mode) begin
      $display("fields in the mode set by the handover %0d", num_search_fields);
      if (num_search_fields == 0) fail("no fields after a handover mode change");
    end
    $display("TEST PASSED writes %0d releases %0d fields %0d", num_writes, num_releases,
             num_fields);
    $finish;
  end

endmodule
