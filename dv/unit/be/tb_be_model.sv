`include "hwk_assert.svh"

// hwk_be_top with the lock unit, checked against the reference model of the back end
module tb_be_model #(
    parameter int unsigned CrossStages = 0
);
  import hwk_pkg::*;
  import hwk_model_pkg::*;
  import hwk_model_be_pkg::*;

  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned NumRounds = 300;
  localparam logic [15:0] L2IfRateAddr = 16'h0900;

  logic clk;
  logic rst_n = 1'b1;
  int unsigned seed;
  longint unsigned cycle;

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

  hwk_be_top #(
      .CrossStages(CrossStages)
  ) u_dut (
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

  // reference model and the scheduler's view of the contexts
  hwk_be_config model_cfg;
  hwk_be_model model;
  hwk_chan_model chans[NumChannels];
  int unsigned checked_updates[NumChannels];
  ctl_ctx_t ctx[NumChannels];
  generation_t gen[NumChannels];
  int count[NumChannels];
  bit active[NumChannels];
  chan_mode_e mode[NumChannels];
  epoch_fields_t exp_fields[$];
  lock_in_t exp_lock_in[$];
  lock_out_t exp_lock_out[$];
  int unsigned num_writes;
  int unsigned num_fields;
  int unsigned num_dumps;
  bit cn0_free;
  bit held_l2;
  int unsigned held_writes;
  int unsigned num_pll;
  int unsigned num_slips;
  int unsigned num_steps;

  // code rates of a run with the extreme code gain
  localparam code_rate_t CodeRateLow = 32'h0800_0000;
  localparam code_rate_t CodeRateHigh = 32'h2000_0000;
  localparam int unsigned LimitDumps = 20;

  bit code_limit;
  int unsigned rate_high[NumChannels];
  int unsigned rate_low[NumChannels];
  code_rate_t rate_written[NumChannels][$];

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
      ctl_rd_ready <= ($urandom_range(0, 3) != 0);
      ctl_wr_ready <= ($urandom_range(0, 3) != 0);
      if (ctl_rd_valid && ctl_rd_ready) begin
        rd_pipe.push_back(ctx[ctl_rd_chan]);
        rd_due.push_back(32'(cycle) + $urandom_range(1, 4));
      end
      ctl_rd_rsp_valid <= 1'b0;
      if (rd_due.size() > 0 && rd_due[0] <= 32'(cycle)) begin
        ctl_rd_rsp_valid <= 1'b1;
        ctl_rd_rsp <= rd_pipe.pop_front();
        void'(rd_due.pop_front());
      end
    end
  end

  // every write is the next update the model made for that channel
  always @(posedge clk) begin
    if (rst_n && ctl_wr_valid && ctl_wr_ready) begin
      channel_t c;
      int unsigned k;
      c = ctl_wr.chan;
      num_writes++;
      k = checked_updates[c] + 1;
      if (ctl_wr.gen != gen[c]) fail($sformatf("stale write to channel %0d", c));
      if (k >= chans[c].update_rates.size())
        fail($sformatf("write to %0d the model did not make", c));
      if (ctl_wr.ctl.pend_block != block_tag_t'(chans[c].update_block[k])
          || ctl_wr.ctl.pend != chans[c].update_rates[k]) begin
        $display("channel %0d got  block %0d %p", c, ctl_wr.ctl.pend_block, ctl_wr.ctl.pend);
        $display("channel %0d want block %0d %p", c, chans[c].update_block[k],
                 chans[c].update_rates[k]);
        fail($sformatf("update %0d of channel %0d", k, c));
      end
      checked_updates[c] = k;
      if (ctl_wr.ctl.pend.code_rate == CodeRateHigh) rate_high[c]++;
      if (ctl_wr.ctl.pend.code_rate == CodeRateLow) rate_low[c]++;
      rate_written[c].push_back(ctl_wr.ctl.pend.code_rate);
      if (c >= NumL1Channels && ctl_wr.ctl.hold) held_writes++;
      if (ctl_wr.ctl.step.valid && ctl_wr.ctl.step.block == ctl_wr.ctl.pend_block) num_steps++;
      ctx[c] = ctl_wr.ctl;
    end
  end

  always @(posedge clk) begin
    if (rst_n && release_valid) begin
      if (count[release_chan] <= 0) fail("release with nothing in flight");
      count[release_chan]--;
      if (release_chan < NumL1Channels) count[release_chan+20]--;
    end
    if (rst_n && fields_valid) begin
      epoch_fields_t e;
      num_fields++;
      if (fields.lock.state == LockPll) num_pll++;
      if (fields.lock.slip) num_slips++;
      if (exp_fields.size() == 0) fail("unexpected epoch fields");
      e = exp_fields.pop_front();
      if (cn0_free) e.cn0 = fields.cn0;
      if (fields != e) begin
        $display("got  %p", fields);
        $display("want %p", e);
        fail($sformatf("fields of channel %0d", e.chan));
      end
    end
  end

  // the lock unit's inputs come from the back end, its outputs from the lock unit
  always @(posedge clk) begin
    if (rst_n && u_dut.u_track.lock_send) begin
      lock_in_t e;
      if (exp_lock_in.size() == 0) fail("unexpected lock input");
      e = exp_lock_in.pop_front();
      if (u_dut.u_track.lock_in != e) begin
        $display("got  %p", u_dut.u_track.lock_in);
        $display("want %p", e);
        fail("lock input");
      end
    end
    if (rst_n && u_dut.u_track.lock_out_valid) begin
      lock_out_t e;
      if (exp_lock_out.size() == 0) fail("unexpected lock output");
      e = exp_lock_out.pop_front();
      if (cn0_free) e.cn0 = u_dut.u_track.lock_out.cn0;
      if (u_dut.u_track.lock_out != e) begin
        $display("lock out chan %0d got cn0 %0d want %0d (lock in block %0d offset %0d)", e.chan,
                 u_dut.u_track.lock_out.cn0, e.cn0, u_dut.u_lock.u_lock.in_i.block,
                 u_dut.u_lock.u_lock.in_i.offset);
        $display("got  %p", u_dut.u_track.lock_out);
        $display("want %p", e);
        fail("lock output");
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
  end

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    int unsigned wait_cycles;
    @(negedge clk);
    reg_req = '{valid: 1'b1, write: 1'b1, addr: addr, wdata: data, wstrb: 4'hF};
    @(negedge clk);
    reg_req = '0;
    wait_cycles = 0;
    while (!reg_rsp.ready) begin
      @(negedge clk);
      if (++wait_cycles > 50) fail($sformatf("no register answer at 0x%04h", addr));
    end
    if (reg_rsp.error) fail($sformatf("register write at 0x%04h refused", addr));
  endtask

  task automatic do_install(channel_t c, chan_mode_e m, carr_rate_t rate, code_rate_t code, bit h,
                            bit aid, block_t start);
    hwk_chan_config cc;
    ctl_ctx_t x;
    while (!be_idle || count[c] != 0 || (c < 20 && count[c+20] != 0)) @(negedge clk);
    for (int k = 0; k < NumChannels; k++) begin
      if (chans[k].update_rates.size() != 0 && checked_updates[k] + 1 != chans[k].update_rates.size()) begin
        fail($sformatf("channel %0d has updates the back end did not write", k));
      end
    end
    cc = new;
    cc.mode = m;
    cc.gen = gen[c] + 1'b1;
    cc.start_block = start;
    cc.rates = '0;
    cc.rates.carr_rate = rate;
    cc.rates.code_rate = code;
    cc.rates.int_len = 5'd1;
    cc.rates.aid_en = aid;
    cc.coef_set = 2'($urandom_range(0, 3));
    cc.hold = h;
    cc.cm_reset = 27'o742417664;
    cc.cl_reset = 27'o624145772;
    x = '0;
    x.mode = m;
    x.hold = h;
    x.gen = cc.gen;
    x.coef_set = cc.coef_set;
    x.cur = cc.rates;
    gen[c] = cc.gen;
    ctx[c] = x;
    active[c] = (m != ModeOff);
    mode[c] = m;
    model.install(c, cc);
    checked_updates[c] = 0;
    @(negedge clk);
    install = '{chan: c, gen: x.gen, block: start[15:0], ctl: x};
    install_valid = 1'b1;
    while (!install_ready) @(negedge clk);
    @(negedge clk);
    install_valid = 1'b0;
    @(negedge clk);
    while (!be_idle) @(negedge clk);
  endtask

  // one done pulse for each install taken, and none before the back end is idle again
  int unsigned installs_taken = 0;
  int unsigned installs_done = 0;

  always @(posedge clk) begin
    if (rst_n && install_valid && install_ready) installs_taken++;
    if (rst_n && install_done) begin
      installs_done++;
      if (installs_done != installs_taken) fail("install done without an install");
    end
  end

  // entries follow one another in consecutive cycles when tight is set
  bit tight;

  task automatic push_entry(be_entry_t e, acc_t a);
    if (!tight) @(negedge clk);
    be_entry = e;
    be_acc   = a;
    be_valid = 1'b1;
    while (!be_ready) @(negedge clk);
    @(negedge clk);
    be_valid = 1'b0;
    be_entry = '0;
    if (!tight) repeat ($urandom_range(0, 3)) @(negedge clk);
  endtask

  // the same entry goes to the model, in queue order
  task automatic send(be_entry_kind_e kind, channel_t c, block_t b, acc_t a);
    model_entry_t me;
    dump_info_t info;
    epoch_fields_t f;
    bit f_valid;
    offset_t offset;
    period_count_t period;
    offset = 8'($urandom());
    period = 7'(dump_number[c] % 20);
    me.kind = kind;
    me.chan = c;
    me.gen = gen[c];
    me.sample = {b, offset};
    me.acc = a;
    me.code_period = period;
    me.cl_unknown = '0;
    model.process(me, info, f, f_valid);
    if (f_valid) exp_fields.push_back(f);
    if (kind == EntryDump && gen[c] == chans[c].gen && active[c]) begin
      exp_lock_in.push_back(info.lock_in);
      exp_lock_out.push_back(info.lock_out);
    end
    if (kind == EntryDump) begin
      num_dumps++;
      count[c]++;
      if (c < NumL1Channels) count[c+20]++;
    end
    push_entry(
        '{
            kind: kind,
            chan: c,
            gen: gen[c],
            block: b,
            offset: offset,
            period: (kind == EntryDump) ? period : '0
        },
        a);
  endtask

  // Channel whose phase steps every ten dumps, for the slip of a same-channel run. It is kept
  // free of drift and of prompt spikes so that it reaches pll on every seed.
  int step_chan = -1;

  // prompts that drift in phase from dump to dump, with noise, so the locks and loops move
  function automatic acc_t make_dump(channel_t c, int unsigned n);
    acc_t a;
    real  phase;
    real  amp;
    phase = (c % 3 == 0 && c != step_chan) ? 0.37 * real'(n) + 0.1 * real'(c) :
        0.05 + 0.001 * real'($urandom_range(0, 100));
    if (c < NumL1Channels && (n / 20) % 2 == 1) phase = phase + 3.14159265;
    if (c == 2 && n > 120) phase = phase + 0.9;
    if (c == step_chan && n > 20) phase = phase + 0.9 * real'((n / 10) % 2);
    amp = 2.0e6 * (1.0 + 0.3 * real'($urandom_range(0, 100)) / 100.0);
    for (int arm = 0; arm < NumArms; arm++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        real scale;
        scale = (arm == ArmPrompt) ? 1.0 : ((arm == ArmEarly || arm == ArmLate) ? 0.6 : 0.2);
        if (arm == ArmEarly) scale = scale + 0.01 * real'($urandom_range(0, 20));

        // e_c of +2/3, then -2/3, then near zero
        if (code_limit && n <= LimitDumps) begin
          if (arm == ArmEarly) scale = 1.0;
          if (arm == ArmLate) scale = 0.2;
        end else if (code_limit && n <= 2 * LimitDumps) begin
          if (arm == ArmEarly) scale = 0.2;
          if (arm == ArmLate) scale = 1.0;
        end else if (code_limit && arm == ArmEarly) begin
          scale = 0.6;
        end
        a[arm][slot].i = 32'($rtoi(amp * scale * $cos(phase)) + $urandom_range(0, 40000) - 20000);
        a[arm][slot].q = 32'($rtoi(amp * scale * $sin(phase)) + $urandom_range(0, 40000) - 20000);
      end
    end
    if (c != step_chan && $urandom_range(0, 9) == 0) a[ArmPrompt][SlotCm].i = $urandom();
    return a;
  endfunction

  int unsigned dump_number[NumChannels];

  // One channel alone, each dump followed in the next cycle by its epoch token and sent as soon
  // as the back end releases the dump before it, so that the token meets the write-back of its
  // own dump. With the partner, the aided L2 channel's dumps and tokens go in between.
  int unsigned token_slips;

  task automatic same_channel(channel_t c, block_t first, int unsigned dumps, bit partner);
    channel_t p;
    p = channel_t'(32'(c) + NumL1Channels);
    tight = 1'b1;
    for (int unsigned k = 0; k < dumps; k++) begin
      block_t b;
      int unsigned slips_before;
      b = first + block_t'(k);
      while (count[c] != 0) @(negedge clk);
      dump_number[c]++;
      slips_before = num_slips;
      send(EntryDump, c, b, make_dump(c, dump_number[c]));
      send(EntryEpoch, c, b, '0);
      if (partner) begin
        while (count[p] != 0) @(negedge clk);
        dump_number[p]++;
        send(EntryDump, p, b, make_dump(p, dump_number[p]));
        send(EntryEpoch, p, b, '0);
      end
      if (k % 8 == 7) begin
        push_entry('{kind: EntryMarker, chan: '0, gen: '0, block: b, offset: '0, period: '0},
                   '0);
      end
      while (exp_fields.size() != 0) @(negedge clk);
      if (num_slips != slips_before) token_slips++;
    end
    tight = 1'b0;
  endtask

  task automatic run_rounds(block_t first, int unsigned rounds);
    for (int unsigned k = 0; k < rounds; k++) begin
      block_t b;
      bit epoch;
      b = first + block_t'(k);
      epoch = ($urandom_range(0, 5) == 0);
      for (int c = 0; c < NumChannels; c++) begin
        if (!active[c]) continue;
        if (epoch && $urandom_range(0, 1) == 0) send(EntryEpoch, channel_t'(c), b, '0);
        if (count[c] == 0 && $urandom_range(0, 3) != 0) begin
          dump_number[c]++;
          send(EntryDump, channel_t'(c), b, make_dump(channel_t'(c), dump_number[c]));
          if (epoch && $urandom_range(0, 1) == 0) send(EntryEpoch, channel_t'(c), b, '0);
        end
      end
      if (epoch) begin
        push_entry('{kind: EntryMarker, chan: '0, gen: '0, block: b, offset: '0, period: '0},
                   '0);
      end
      repeat ($urandom_range(20, 120)) @(negedge clk);
    end
  endtask

  int unsigned same_chan;

  initial begin
    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    tight = 1'b0;
    token_slips = 0;
    num_writes = 0;
    num_fields = 0;
    num_dumps = 0;
    cn0_free = $test$plusargs("cn0_free");
    held_l2 = $test$plusargs("held_l2");
    code_limit = $test$plusargs("code_limit");
    held_writes = 0;
    num_pll = 0;
    num_slips = 0;
    num_steps = 0;
    rst_n = 1'b0;
    be_valid = 1'b0;
    be_entry = '0;
    be_acc = '0;
    install_valid = 1'b0;
    install = '0;
    reg_req = '0;
    l1_if_rate = carr_rate_t'(32'd1_079_000_000 + $urandom_range(0, 1000));
    model_cfg = new;
    model_cfg.l1_if_rate = l1_if_rate;
    model_cfg.l2_if_rate = carr_rate_t'(32'd1_080_000_000 + $urandom_range(0, 1000));
    model = new(model_cfg);
    for (int c = 0; c < NumChannels; c++) begin
      chans[c] = new(c);
      model.attach(c, chans[c]);
      ctx[c] = '0;
      gen[c] = 8'($urandom());
      count[c] = 0;
      active[c] = 0;
      mode[c] = ModeOff;
      checked_updates[c] = 0;
      dump_number[c] = 0;
      rate_high[c] = 0;
      rate_low[c] = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // short lock windows and counts, so that channels reach pll and bit sync in a short run
    reg_write(16'h0A08, 32'h0000_0A05);
    reg_write(16'h0A0C, 32'd3);
    reg_write(16'h0A10, 32'h0080_0100);
    reg_write(16'h0A18, 32'd4);
    reg_write(16'h0A1C, 32'h0000_1402);
    model_cfg.pll_on = 5;
    model_cfg.pll_off = 10;
    model_cfg.cn0_window = 3;
    model_cfg.code_on = 'h100;
    model_cfg.code_off = 'h80;
    model_cfg.bs_min = 4;
    model_cfg.bs_margin = 2;
    model_cfg.bs_int_len = 20;

    // loop gains that keep the rates moving
    reg_write(L2IfRateAddr, 32'(model_cfg.l2_if_rate));
    for (int k = 0; k < 8; k++) begin
      for (int g = 0; g < 7; g++) begin
        logic [31:0] v;
        v = $urandom() & 32'h0000_FFFF;
        v[20:16] = 5'($urandom_range(14, 26));
        model_cfg.coef[k][g] = v;
        reg_write(16'h0800 + 16'(k * 32 + g * 4), v);
      end
    end

    // D1 of 32767 with shift 0, which moves V by 2^30 e_c and so past both limits
    if (code_limit) begin
      for (int k = 0; k < 8; k++) begin
        model_cfg.coef[k][GainD1] = 32'h0000_7FFF;
        reg_write(16'h0800 + 16'(k * 32 + 32'(GainD1) * 4), 32'h0000_7FFF);
      end
    end

    do_install(6'd20, ModeCm, carr_rate_t'(model_cfg.l2_if_rate + 32'sd4000), 32'h1000_0100, 1'b0,
               1'b1, 56'd100);
    do_install(6'd0, ModeCa, carr_rate_t'(l1_if_rate + 32'sd52000), 32'h1000_0040, 1'b0, 1'b0,
               56'd100);
    do_install(6'd1, ModeCa, carr_rate_t'(l1_if_rate - 32'sd81000), 32'h0FFF_FF00, 1'b1, 1'b0,
               56'd100);
    do_install(6'd21, ModeCm, carr_rate_t'(model_cfg.l2_if_rate - 32'sd600), 32'h0FFF_FFF0, 1'b0,
               1'b1, 56'd100);
    do_install(6'd2, ModeCa, carr_rate_t'(l1_if_rate + 32'sd700), 32'h1000_0000, 1'b0, 1'b0,
               56'd100);
    do_install(6'd22, ModeClSearch, carr_rate_t'(model_cfg.l2_if_rate + 32'sd90), 32'h1000_0010,
               1'b0, 1'b1, 56'd100);
    do_install(6'd25, ModeCl, carr_rate_t'(model_cfg.l2_if_rate + 32'sd9), 32'h1000_0000, 1'b0,
               1'b0, 56'd100);

    // held L2 channels under aiding, one installed before its L1 channel and one after
    if (held_l2) begin
      do_install(6'd23, ModeCm, carr_rate_t'(model_cfg.l2_if_rate - 32'sd7000), 32'h1000_0020,
                 1'b1, 1'b1, 56'd100);
      do_install(6'd3, ModeCa, carr_rate_t'(l1_if_rate + 32'sd61000), 32'h1000_0030, 1'b0, 1'b0,
                 56'd100);
      do_install(6'd4, ModeCa, carr_rate_t'(l1_if_rate - 32'sd45000), 32'h0FFF_FFD0, 1'b0, 1'b0,
                 56'd100);
      do_install(6'd24, ModeCm, carr_rate_t'(model_cfg.l2_if_rate + 32'sd300), 32'h1000_0000,
                 1'b1, 1'b1, 56'd100);
    end
    if (code_limit) begin
      same_channel(6'd0, 56'd100, 3 * LimitDumps, 1'b1);
      for (int c = 0; c < NumChannels; c += NumL1Channels) begin
        $display("channel %0d writes %0d at 2^29 %0d at 2^27 %0d", c, rate_written[c].size(),
                 rate_high[c], rate_low[c]);
        if (rate_high[c] == 0 || rate_low[c] == 0) fail($sformatf("channel %0d missed a limit", c));
        for (int k = rate_written[c].size() - 10; k < rate_written[c].size(); k++) begin
          if (rate_written[c][k] <= CodeRateLow || rate_written[c][k] >= CodeRateHigh) begin
            fail($sformatf("channel %0d did not leave the limits, V %h", c, rate_written[c][k]));
          end
        end
      end
    end else if ($value$plusargs("same_chan=%d", same_chan)) begin
      step_chan = int'(same_chan);
      same_channel(channel_t'(same_chan), 56'd100, NumRounds / 2, $test$plusargs("partner"));
      $display("tokens right behind a slipped dump %0d", token_slips);
      if (token_slips == 0) fail("no slip reached the token behind its dump");
    end else begin
      run_rounds(56'd100, NumRounds / 2);
    end

    if (!code_limit) begin
      do_install(6'd0, ModeCa, carr_rate_t'(l1_if_rate - 32'sd33333), 32'h1000_0000, 1'b0, 1'b0,
                 56'd100 + 56'(NumRounds));
      if (held_l2) begin
        do_install(6'd3, ModeOff, 0, 0, 1'b0, 1'b0, 56'd100 + 56'(NumRounds));
        do_install(6'd4, ModeCa, carr_rate_t'(l1_if_rate + 32'sd12000), 32'h1000_0000, 1'b0, 1'b0,
                   56'd100 + 56'(NumRounds));
      end
      run_rounds(56'd100 + 56'(NumRounds), NumRounds / 4);
      do_install(6'd2, ModeOff, 0, 0, 1'b0, 1'b0, 56'd100 + 56'(2 * NumRounds));
      do_install(6'd0, ModeOff, 0, 0, 1'b0, 1'b0, 56'd100 + 56'(2 * NumRounds));
      if (held_l2) begin
        do_install(6'd3, ModeCa, carr_rate_t'(l1_if_rate - 32'sd2500), 32'h1000_0000, 1'b0, 1'b0,
                   56'd100 + 56'(2 * NumRounds));
        do_install(6'd4, ModeOff, 0, 0, 1'b0, 1'b0, 56'd100 + 56'(2 * NumRounds));
      end
      run_rounds(56'd100 + 56'(2 * NumRounds), NumRounds / 4);
    end

    while (!be_idle) @(negedge clk);
    repeat (20) @(negedge clk);
    if (exp_fields.size() != 0) fail("fields missing");
    if (installs_done != installs_taken) fail("install done pulses do not match the installs");
    for (int c = 0; c < NumChannels; c++) begin
      if (count[c] != 0) fail($sformatf("channel %0d not released", c));
      if (chans[c].update_rates.size() != 0 && checked_updates[c] + 1 != chans[c].update_rates.size()) begin
        fail($sformatf("channel %0d has updates the back end did not write", c));
      end
    end
    $display("fields in pll %0d, with slip %0d, alignment steps %0d", num_pll, num_slips,
             num_steps);
    if (held_l2) begin
      $display("aiding writes into held L2 channels %0d", held_writes);
      if (held_writes == 0) fail("no aiding write reached a held L2 channel");
    end
    $display("TEST PASSED dumps %0d writes %0d fields %0d", num_dumps, num_writes, num_fields);
    $finish;
  end

endmodule
