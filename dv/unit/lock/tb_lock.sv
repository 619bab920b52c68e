module tb_lock;

  import hwk_pkg::*;
  import tb_lock_pkg::*;

  logic clk;
  logic rst_n;
  logic clear_valid;
  channel_t clear_chan;
  logic in_valid;
  logic in_ready;
  lock_in_t in_data;
  logic out_valid;
  lock_out_t out_data;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  hwk_lock_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_valid_i   (clear_valid),
      .clear_chan_i    (clear_chan),
      .clear_mode_i    (ModeCm),
      .clear_hold_i    (1'b0),
      .clear_cl_reset_i('0),
      .jump_row_i      ('0),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_i            (in_data),
      .out_valid_o     (out_valid),
      .out_o           (out_data),
      .ho_valid_i      (1'b0),
      .ho_ready_o      (),
      .ho_i            ('0),
      .ho_valid_o      (),
      .ho_o            (),
      .reg_req_i       (reg_req),
      .reg_rsp_o       (reg_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // bench state
  typedef struct {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
  } reg_op_t;

  lock_model          model;
  cfg_t               cfg;
  lock_in_t           pending            [ $];
  lock_out_t          expected           [ $];
  lock_out_t          seen               [ $];
  reg_op_t            reg_ops            [ $];
  reg_rsp_t           reg_expected;
  logic               reg_outstanding;
  logic        [31:0] reg_last_rdata;
  logic               reg_last_error;
  int                 idle_percent;
  logic               clear_request;
  channel_t           clear_request_chan;
  logic               driving;
  longint             cycle;
  longint             watchdog_limit;
  longint             last_accept;
  int                 checked;
  int unsigned        seed;
  string              test_name;
  bit                 verbose;
  int                 clears_with_dump;
  int                 last_chan;
  int                 clears_in_flight;
  int                 clears_while_waiting;
  longint             accept_cycle       [64];

  // dumps taken by the input register, modelled when they enter the pipeline
  typedef struct {
    lock_in_t dump;
    cfg_t     cfg;
  } held_dump_t;

  held_dump_t held[$];

  function automatic lock_in_t random_bits();
    logic [$bits(lock_in_t)-1:0] bits;
    for (int k = 0; k < $bits(lock_in_t); k += 32) begin
      bits = (bits << 32) | $bits(lock_in_t)'($urandom());
    end
    return lock_in_t'(bits);
  endfunction

  task automatic fail(string msg);
    $display("TEST FAILED %s (cycle %0d)", msg, cycle);
    $fatal(1, "%s", msg);
  endtask

  function automatic string show(lock_out_t o);
    return $sformatf(
        "chan %0d pl %0d cl %0d bs %0d slip %0d state %0d cn0 %0d align %0d adj %0d len %0d",
        o.chan,
        o.flags.phase_lock,
        o.flags.code_lock,
        o.flags.bit_sync,
        o.flags.slip,
        o.flags.state,
        o.cn0,
        o.align_valid,
        o.period_adj,
        o.int_len
    );
  endfunction

  // handover registers, with no dumps sent to the sequencer in this bench
  logic [31:0] ho_ctrl = 32'h400;
  logic [31:0] ho_thr = 32'h201;

  // register file as the specification describes it
  function automatic reg_rsp_t reg_expect(reg_op_t op);
    reg_rsp_t rsp;
    logic     known;
    logic     legal;
    rsp = '0;
    rsp.ready = 1'b1;
    known = 1'b1;
    legal = 1'b1;
    case (op.addr)
      16'h0A00: begin
        rsp.rdata = 32'(cfg.iq_shift);
        legal = op.wdata[4:0] <= 16;
      end
      16'h0A04: rsp.rdata = 32'(cfg.pli_frac) | (32'(cfg.pli_shift) << 8);
      16'h0A08: begin
        rsp.rdata = 32'(cfg.pll_on) | (32'(cfg.pll_off) << 8);
        legal = op.wdata[7:0] != 0 && op.wdata[15:8] != 0;
      end
      16'h0A0C: begin
        rsp.rdata = 32'(cfg.cn0_win);
        legal = op.wdata[3:0] != 0 && op.wdata[3:0] <= 10;
      end
      16'h0A10: begin
        rsp.rdata = 32'(cfg.code_on) | (32'(cfg.code_off) << 16);
        legal = op.wdata[31:16] <= op.wdata[15:0];
      end
      16'h0A14: rsp.rdata = 32'(cfg.slip_thr);
      16'h0A18: rsp.rdata = 32'(cfg.bs_min);
      16'h0A28: begin
        rsp.rdata = 32'(cfg.code_count);
        legal = op.wdata[3:0] != 0;
      end
      16'h0A1C: begin
        rsp.rdata = 32'(cfg.bs_margin) | (32'(cfg.bs_int_len) << 8);
        legal = op.wdata[7:0] != 0 && op.wdata[12:8] inside {1, 2, 4, 5, 10, 20};
      end
      16'h0A20: begin
        rsp.rdata = ho_ctrl;
        legal = op.wdata[11:8] != 0;
      end
      16'h0A24: rsp.rdata = ho_thr;
      16'h0A2C: rsp.rdata = 32'(cfg.iq_extra_l2) | (32'(cfg.iq_extra_sync) << 8);
      default: begin
        known = op.addr >= 16'h0A80 && op.addr < 16'h0AD0 && op.addr[1:0] == 2'b00;
        legal = 1'b0;
      end
    endcase
    if (op.write) begin
      rsp.rdata = '0;
      rsp.error = !known || !legal || op.wstrb != 4'hF;
      if (!rsp.error) begin
        case (op.addr)
          16'h0A00: cfg.iq_shift = int'(op.wdata[4:0]);
          16'h0A04: begin
            cfg.pli_frac  = int'(op.wdata[7:0]);
            cfg.pli_shift = int'(op.wdata[11:8]);
          end
          16'h0A08: begin
            cfg.pll_on  = int'(op.wdata[7:0]);
            cfg.pll_off = int'(op.wdata[15:8]);
          end
          16'h0A0C: cfg.cn0_win = int'(op.wdata[3:0]);
          16'h0A10: begin
            cfg.code_on  = int'(op.wdata[15:0]);
            cfg.code_off = int'(op.wdata[31:16]);
          end
          16'h0A14: cfg.slip_thr = int'(op.wdata[15:0]);
          16'h0A18: cfg.bs_min = int'(op.wdata[15:0]);
          16'h0A28: cfg.code_count = int'(op.wdata[3:0]);
          16'h0A2C: begin
            cfg.iq_extra_l2   = int'(op.wdata[3:0]);
            cfg.iq_extra_sync = int'(op.wdata[11:8]);
          end
          16'h0A1C: begin
            cfg.bs_margin  = int'(op.wdata[7:0]);
            cfg.bs_int_len = int'(op.wdata[12:8]);
          end
          16'h0A20: ho_ctrl = op.wdata & 32'h0F01;
          16'h0A24: ho_thr = op.wdata & 32'h0F0F;
          default:  ;
        endcase
      end
    end else begin
      rsp.error = !known;
      if (!known) begin
        rsp.rdata = '0;
      end
    end
    return rsp;
  endfunction

  // drive on the falling bit_edge, then score what the rising bit_edge will take
  initial begin
    clear_valid = 1'b0;
    clear_chan = '0;
    in_valid = 1'b0;
    in_data = '0;
    reg_req = '0;
    driving = 1'b0;
    reg_outstanding = 1'b0;
    clear_request = 1'b0;
    cycle = 0;
    forever begin
      @(negedge clk);
      cycle++;
      if (cycle == 1) begin
        void'($urandom(seed + 1));
      end
      if (cycle > watchdog_limit) begin
        fail($sformatf("watchdog after %0d cycles", cycle));
      end
      if (pending.size() != 0 && cycle - last_accept > 5000) begin
        fail("no dump accepted for 5000 cycles");
      end

      // inputs
      if (!driving && rst_n) begin
        if (pending.size() != 0 && $urandom_range(99) >= idle_percent) begin
          in_valid = 1'b1;
          in_data  = pending[0];
          driving  = 1'b1;
        end else begin
          in_valid = 1'b0;
          in_data  = random_bits();
        end
      end
      clear_valid = clear_request;
      clear_chan = clear_request_chan;
      clear_request = 1'b0;
      reg_req = '0;
      if (!reg_outstanding && reg_ops.size() != 0 && rst_n) begin
        reg_op_t op;
        op = reg_ops.pop_front();
        reg_req.valid = 1'b1;
        reg_req.write = op.write;
        reg_req.addr = op.addr;
        reg_req.wdata = op.wdata;
        reg_req.wstrb = op.wstrb;
      end

      #1;
      if (!rst_n) begin
        if (in_ready) begin
          fail("in_ready_o high during reset");
        end
        continue;
      end

      // results
      if (out_valid) begin
        lock_out_t want;
        if (expected.size() == 0) begin
          fail($sformatf("unexpected result %s", show(out_data)));
        end
        want = expected.pop_front();
        if (out_data !== want) begin
          fail($sformatf("result mismatch\n  seen %s\n  want %s", show(out_data), show(want)));
        end
        seen.push_back(out_data);
        if (verbose) begin
          $display("%0d result %s", cycle, show(out_data));
        end
        checked++;
      end

      // register answers come one cycle after the request
      if (reg_outstanding) begin
        if (!reg_rsp.ready) begin
          fail("register request not answered item the next cycle");
        end
        if (reg_rsp.error !== reg_expected.error ||
            (!reg_expected.error && reg_rsp.rdata !== reg_expected.rdata)) begin
          fail($sformatf(
               "register answer error %0d rdata %h, want error %0d rdata %h",
               reg_rsp.error,
               reg_rsp.rdata,
               reg_expected.error,
               reg_expected.rdata
               ));
        end
        reg_last_rdata  = reg_rsp.rdata;
        reg_last_error  = reg_rsp.error;
        reg_outstanding = 1'b0;
      end else if (reg_rsp.ready) begin
        fail("register answer without a request");
      end

      // events of the coming bit_edge, clear first
      if (clear_valid) begin
        if (u_dut.issue && held.size() != 0 && held[0].dump.chan == clear_chan) begin
          clears_with_dump++;
        end else if (held.size() != 0 && held[0].dump.chan == clear_chan) begin
          clears_while_waiting++;
        end else if (cycle - accept_cycle[clear_chan] < 52) begin
          clears_in_flight++;
        end
        model.clear(int'(clear_chan));
        if (verbose) begin
          $display("%0d clear %0d", cycle, clear_chan);
        end
      end
      if (u_dut.issue) begin
        held_dump_t next;
        if (held.size() == 0) begin
          fail("dump entered the pipeline without one taken");
        end
        next = held.pop_front();
        expected.push_back(model.dump(next.dump, next.cfg));
        if (verbose) begin
          $display("%0d issue %0d: %s", cycle, next.dump.chan, show(expected[$]));
        end
      end
      if (in_valid && in_ready) begin
        held.push_back('{dump: in_data, cfg: cfg});
        if (verbose) begin
          $display("%0d accept %0d", cycle, in_data.chan);
        end
        void'(pending.pop_front());
        driving = 1'b0;
        last_accept = cycle;
        accept_cycle[in_data.chan] = cycle;
        last_chan = int'(in_data.chan);
      end
      if (reg_req.valid) begin
        reg_op_t op;
        op.write = reg_req.write;
        op.addr = reg_req.addr;
        op.wdata = reg_req.wdata;
        op.wstrb = reg_req.wstrb;
        reg_expected = reg_expect(op);
        reg_outstanding = 1'b1;
      end
    end
  end

  task automatic reg_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    reg_op_t op;
    op.write = 1'b1;
    op.addr  = addr;
    op.wdata = data;
    op.wstrb = strb;
    reg_ops.push_back(op);
  endtask

  task automatic reg_read(logic [15:0] addr);
    reg_op_t op;
    op.write = 1'b0;
    op.addr  = addr;
    op.wdata = $urandom();
    op.wstrb = 4'($urandom());
    reg_ops.push_back(op);
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 60) begin
      @(negedge clk);
      #2;
      if (pending.size() == 0 && !driving && reg_ops.size() == 0 && !reg_outstanding &&
          expected.size() == 0 && held.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic apply_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    driving = 1'b0;
    reg_req = '0;
    reg_outstanding = 1'b0;
    expected.delete();
    held.delete();
    model.reset();
    cfg = cfg_reset();
    repeat (length) @(negedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  task automatic clear_channel(int c);
    @(negedge clk);
    clear_request = 1'b1;
    clear_request_chan = channel_t'(c);
    @(negedge clk);
  endtask

  // registers
  task automatic test_regs();
    logic [15:0] addrs[9] = '{
        16'h0A00,
        16'h0A04,
        16'h0A08,
        16'h0A0C,
        16'h0A10,
        16'h0A14,
        16'h0A18,
        16'h0A1C,
        16'h0A28
    };
    foreach (addrs[k]) begin
      reg_read(addrs[k]);
    end
    reg_read(16'h0A20);
    reg_read(16'h0A24);
    reg_read(16'h0A2C);
    reg_read(16'h0A80);
    reg_read(16'h0ACC);
    reg_read(16'h0AD0);
    reg_read(16'h0A82);
    reg_write(16'h0A80, 32'd1);
    reg_write(16'h0A20, 32'h0000_0001);
    reg_write(16'h0A20, 32'hFFFF_FF01);
    reg_read(16'h0A20);
    reg_write(16'h0A24, 32'hFFFF_FFFF);
    reg_read(16'h0A24);
    reg_read(16'h0AFC);
    reg_read(16'h0A02);
    reg_write(16'h0A00, 32'd17);
    reg_write(16'h0A00, 32'd16);
    reg_write(16'h0A00, 32'd3, 4'h1);
    reg_write(16'h0A04, 32'h0000_0F80);
    reg_write(16'h0A08, 32'h0000_0100);
    reg_write(16'h0A08, 32'h0000_0001);
    reg_write(16'h0A08, 32'h0000_FFFF);
    reg_write(16'h0A0C, 32'd0);
    reg_write(16'h0A0C, 32'd11);
    reg_write(16'h0A0C, 32'd10);
    reg_write(16'h0A10, 32'h2000_1000);
    reg_write(16'h0A10, 32'h1000_2000);
    reg_write(16'h0A14, 32'hFFFF_1234);
    reg_write(16'h0A18, 32'h0001_0000);
    reg_write(16'h0A1C, 32'h0000_0300);
    reg_write(16'h0A1C, 32'h0000_0305);
    reg_write(16'h0A1C, 32'h0000_0A05);
    reg_write(16'h0A24, 32'h1);
    reg_write(16'h0A28, 32'h0);
    reg_write(16'h0A28, 32'h10);
    reg_write(16'h0A28, 32'hFFFF_FFF3);
    reg_read(16'h0A28);
    reg_write(16'h0A28, 32'h2, 4'h1);
    for (int k = 0; k < 200; k++) begin
      if ($urandom_range(1)) begin
        reg_write(16'h0A00 + 16'(4 * $urandom_range(10)), $urandom(), ($urandom_range(7
                  ) == 0) ? 4'($urandom()) : 4'hF);
      end else begin
        reg_read(16'h0A00 + 16'(4 * $urandom_range(10)));
      end
    end
    foreach (addrs[k]) begin
      reg_read(addrs[k]);
    end
    wait_idle();
  endtask

  task automatic write_cfg();
    reg_write(16'h0A00, 32'(cfg.iq_shift));
    reg_write(16'h0A04, 32'(cfg.pli_frac) | (32'(cfg.pli_shift) << 8));
    reg_write(16'h0A08, 32'(cfg.pll_on) | (32'(cfg.pll_off) << 8));
    reg_write(16'h0A0C, 32'(cfg.cn0_win));
    reg_write(16'h0A10, 32'(cfg.code_on) | (32'(cfg.code_off) << 16));
    reg_write(16'h0A14, 32'(cfg.slip_thr));
    reg_write(16'h0A18, 32'(cfg.bs_min));
    reg_write(16'h0A1C, 32'(cfg.bs_margin) | (32'(cfg.bs_int_len) << 8));
    reg_write(16'h0A28, 32'(cfg.code_count));
    reg_write(16'h0A2C, 32'(cfg.iq_extra_l2) | (32'(cfg.iq_extra_sync) << 8));
  endtask

  // the model's copy follows the bus, so a wanted setting goes through the register queue
  task automatic set_cfg(cfg_t want);
    cfg_t keep;
    keep = cfg;
    cfg  = want;
    write_cfg();
    cfg = keep;
    wait_idle();
  endtask

  // noise-free lock, bit sync, a phase step and a loss of lock
  task automatic test_lock();
    cfg_t       want;
    lock_source src              [5];
    int         dump_index       [5];
    int         handover_slips;
    int         bit_edge         [4];
    int         pll_at           [4];
    int         align_at         [4];
    int         step_dump;
    int         slips_after_step;
    int         loss_slip;
    int         state_prev       [5];
    int         dumps;

    want = cfg_reset();
    want.cn0_win = 4;
    want.pll_on = 10;
    want.pll_off = 4;
    want.bs_min = 6;
    want.bs_margin = 4;
    want.pli_frac = 100;
    want.slip_thr = 'h1000;
    set_cfg(want);

    for (int c = 0; c < 4; c++) begin
      src[c] = new(c, longint'(seed) * 7 + c);
      bit_edge[c] = $urandom_range(19);
      src[c].bit_edge = bit_edge[c];
      src[c].phase = 0.01 * c;
      pll_at[c] = -1;
      align_at[c] = -1;
      state_prev[c] = 0;
    end

    // channel 4 hands over to CL with the prompt upside down
    src[4] = new(4, longint'(seed) * 7 + 4);
    src[4].mode = ModeClVerify;
    src[4].data_on = 0;
    state_prev[4] = 0;
    handover_slips = 0;
    foreach (dump_index[c]) begin
      dump_index[c] = 0;
    end
    step_dump = 300;
    slips_after_step = 0;
    loss_slip = -1;
    dumps = 600;

    for (int n = 0; n < dumps; n++) begin
      if (n == step_dump) begin
        src[0].step_pending = 0.07;
      end
      if (n == 400) begin
        src[1].freq = 0.03;
      end
      if (n == 200) begin
        src[4].mode = ModeCl;
        src[4].step_pending = 0.5;
      end
      for (int c = 0; c < 5; c++) begin
        pending.push_back(src[c].next());
      end
    end
    wait_idle();

    for (int k = 0; k < seen.size(); k++) begin
      int c;
      int n;
      c = int'(seen[k].chan);
      n = dump_index[c]++;
      if (c == 4) begin
        if (seen[k].flags.slip) begin
          if (n != 200) begin
            fail($sformatf("channel 4 slip at dump %0d, handover at 200", n));
          end
          handover_slips++;
        end
        continue;
      end
      if (seen[k].flags.state == LockPll && pll_at[c] < 0) begin
        pll_at[c] = n;
      end
      if (seen[k].align_valid) begin
        align_at[c] = n;
        if (int'(seen[k].period_adj) != (20 - bit_edge[c]) % 20) begin
          fail($sformatf(
               "channel %0d aligned with adjustment %0d, bit edges at period %0d",
               c,
               seen[k].period_adj,
               bit_edge[c]
               ));
        end
      end
      if (c == 0 && seen[k].flags.slip) begin
        if (n != step_dump) begin
          fail($sformatf("channel 0 slip at dump %0d, step at %0d", n, step_dump));
        end
        slips_after_step++;
      end
      if (state_prev[c] == int'(LockPll) && seen[k].flags.state != LockPll) begin
        if (!seen[k].flags.slip) begin
          fail($sformatf("channel %0d left PLL without a slip", c));
        end
        if (c != 1) begin
          fail($sformatf("channel %0d left PLL at dump %0d", c, n));
        end
        if (loss_slip < 0) begin
          loss_slip = n;
        end
      end
      state_prev[c] = int'(seen[k].flags.state);
    end
    for (int c = 0; c < 4; c++) begin
      if (pll_at[c] < 0 || pll_at[c] > 40) begin
        fail($sformatf("channel %0d reached PLL at dump %0d", c, pll_at[c]));
      end
      if (align_at[c] < 0) begin
        fail($sformatf("channel %0d never declared bit sync", c));
      end
      $display("channel %0d PLL at dump %0d, bit sync at dump %0d, bit edge %0d", c, pll_at[c],
               align_at[c], bit_edge[c]);
    end
    if (slips_after_step != 1) begin
      fail("channel 0 phase step did not raise exactly one slip");
    end
    if (loss_slip < 400) begin
      fail("channel 1 never lost phase lock");
    end
    $display("channel 1 lost phase lock at dump %0d", loss_slip);
    if (handover_slips != 1) begin
      fail("channel 4 handover did not raise exactly one slip");
    end
  endtask

  // c/n0 against the generator's value
  task automatic test_cn0();
    cfg_t       want;
    lock_source src        [4];
    real        level      [4] = '{35.0, 40.0, 45.0, 50.0};
    real        sum        [4];
    int         count      [4];
    int         windows;
    int         periods;
    int         per_window;

    if (!$value$plusargs("windows=%d", windows)) begin
      windows = 3;
    end
    if (!$value$plusargs("periods=%d", periods)) begin
      periods = 20;
    end
    want = cfg_reset();
    want.cn0_win = 10;
    want.iq_shift = 8;
    want.bs_min = 65535;
    set_cfg(want);
    per_window = 1 << want.cn0_win;

    for (int c = 0; c < 4; c++) begin
      src[c] = new(c, longint'(seed) * 13 + c);
      src[c].periods = periods;
      src[c].phase = 0.1 * c;
      src[c].freq = 0.0003 * c;
      src[c].set_cn0(level[c]);
      sum[c]   = 0.0;
      count[c] = 0;
    end

    for (int n = 0; n < windows * per_window + 2; n++) begin
      for (int c = 0; c < 4; c++) begin
        pending.push_back(src[c].next());
      end
      if (pending.size() > 256) begin
        while (pending.size() > 64) begin
          @(negedge clk);
        end
      end
    end
    wait_idle();

    foreach (model.windows[k]) begin
      int  c;
      real db;
      c  = model.windows[k].chan;
      db = real'(model.windows[k].cn0) / 256.0;
      $display("channel %0d window c/n0 %0.2f dB-Hz, double precision %0.2f, true %0.1f", c, db,
               model.windows[k].exact_db, level[c]);
      if (db - model.windows[k].exact_db > 0.25 || model.windows[k].exact_db - db > 0.25) begin
        fail(
            $sformatf(
            "channel %0d fixed-point estimate %0.2f against %0.2f", c, db, model.windows[k].exact_db
            ));
      end
      if (db - level[c] > 1.0 || level[c] - db > 1.0) begin
        fail($sformatf("channel %0d c/n0 %0.2f dB-Hz against %0.1f", c, db, level[c]));
      end
      sum[c] += db;
      count[c]++;
    end
    for (int c = 0; c < 4; c++) begin
      if (count[c] != windows) begin
        fail($sformatf("channel %0d closed %0d windows, want %0d", c, count[c], windows));
      end
      $display("channel %0d mean c/n0 %0.2f dB-Hz, true %0.1f", c, sum[c] / count[c], level[c]);
    end
  endtask

  // bit sync item noise
  task automatic test_bitsync();
    cfg_t       want;
    lock_source src     [4];
    int         bit_edge[4];
    int         found   [4];

    want = cfg_reset();
    want.cn0_win = 6;
    want.bs_min = 30;
    want.bs_margin = 10;
    set_cfg(want);
    for (int c = 0; c < 4; c++) begin
      src[c] = new(c + 8, longint'(seed) * 17 + c);
      bit_edge[c] = $urandom_range(19);
      src[c].bit_edge = bit_edge[c];
      src[c].freq = 0.001 * (c - 2);
      src[c].set_cn0(38.0 + 3.0 * c);
      found[c] = -1;
    end
    for (int n = 0; n < 2500; n++) begin
      for (int c = 0; c < 4; c++) begin
        pending.push_back(src[c].next());
      end
      if (pending.size() > 256) begin
        while (pending.size() > 64) begin
          @(negedge clk);
        end
      end
    end
    wait_idle();
    foreach (seen[k]) begin
      if (seen[k].align_valid) begin
        int c;
        c = int'(seen[k].chan) - 8;
        found[c] = int'(seen[k].period_adj);
      end
    end
    for (int c = 0; c < 4; c++) begin
      $display("channel %0d bit edge %0d, adjustment %0d", c + 8, bit_edge[c], found[c]);
      if (found[c] != (20 - bit_edge[c]) % 20) begin
        fail($sformatf(
             "channel %0d adjustment %0d, bit edges at period %0d", c + 8, found[c], bit_edge[c]));
      end
    end
  endtask

  function automatic lock_in_t random_dump(int c);
    lock_in_t item;
    item = random_bits();
    item.chan = channel_t'(c);
    item.mode = chan_mode_e'($urandom_range(5));
    item.period = period_count_t'($urandom_range(($urandom_range(3) == 0) ? 127 : 19));
    case ($urandom_range(
        3
    ))
      0: begin
        item.prompt.i = AccW'(32'sh8000_0000);
        item.prompt.q = AccW'(32'sh7FFF_FFFF);
      end
      1: begin
        item.prompt.i = AccW'($signed($urandom_range(4000)) - 2000);
        item.prompt.q = AccW'($signed($urandom_range(4000)) - 2000);
      end
      default: ;
    endcase
    return item;
  endfunction

  // A dataless CL prompt of 2^27 held 2 degrees off. At shift 8 it is 16 times the 16-bit range,
  // so I' saturates, Q'/I' is about 0.55 and the channel must never show phase lock. At shift 13
  // it is in range and cos 2 phi is 0.998, so the channel must reach PLL once code lock is set.
  task automatic test_cl_range();
    cfg_t       want;
    lock_source src        [2];
    int         shift      [2] = '{8, 13};
    int         phase_locks[2];
    int         code_locks [2];
    int         pll_at     [2];
    int         index      [2];
    int         dumps;

    dumps = 24;
    want = cfg_reset();
    want.cn0_win = 2;
    want.pll_on = 4;
    for (int c = 0; c < 2; c++) begin
      want.iq_shift = shift[c];
      set_cfg(want);
      src[c] = new(c, longint'(seed) * 11 + c);
      src[c].mode = ModeCl;
      src[c].data_on = 0;
      src[c].periods = 20;
      src[c].amplitude = 134217728.0;
      src[c].phase = 2.0 / 360.0;
      for (int n = 0; n < dumps; n++) begin
        pending.push_back(src[c].next());
      end
      wait_idle();
    end

    foreach (index[c]) begin
      index[c] = 0;
      phase_locks[c] = 0;
      code_locks[c] = 0;
      pll_at[c] = -1;
    end
    foreach (seen[k]) begin
      int c;
      c = int'(seen[k].chan);
      phase_locks[c] += int'(seen[k].flags.phase_lock);
      code_locks[c] += int'(seen[k].flags.code_lock);
      if (seen[k].flags.state == LockPll && pll_at[c] < 0) pll_at[c] = index[c];
      index[c]++;
    end
    for (int c = 0; c < 2; c++) begin
      $display("shift %0d: %0d dumps, %0d with phase lock, %0d with code lock, PLL at dump %0d",
               shift[c], index[c], phase_locks[c], code_locks[c], pll_at[c]);
      if (index[c] != dumps) fail($sformatf("channel %0d gave %0d results", c, index[c]));
      if (code_locks[c] == 0) fail($sformatf("channel %0d never set code lock", c));
    end
    if (phase_locks[0] != 0 || pll_at[0] >= 0) begin
      fail("the saturated CL prompt showed phase lock");
    end
    if (phase_locks[1] != dumps || pll_at[1] < 0 || pll_at[1] > 12) begin
      fail("the CL prompt in range did not reach PLL within 12 dumps");
    end
  endtask

  // Noise-free windows of 4 dumps at three levels. A steady prompt reads 65535, above "on". A
  // prompt alternating with one 20 dB down reads about 24 dB-Hz, below "off", and one alternating
  // with a prompt 6 dB down reads about 36 dB-Hz, between the thresholds. The code lock expected
  // after each window follows the count rule and is checked on the first dump after the window.
  task automatic test_code_count();
    cfg_t       want;
    lock_source src;
    string      plans   [4] = '{"SSLSLMLSLLS", "SSLLMLLS", "SLMS", "SLLMLLLS"};
    int         counts  [4] = '{2, 2, 1, 3};
    string      expects [4] = '{"11111111101", "11100001", "1001", "11111101"};
    int         index   [4];
    int         checks;
    int         windows;

    want = cfg_reset();
    want.cn0_win = 2;
    want.code_on = 40 * 256;
    want.code_off = 30 * 256;
    want.bs_min = 65535;
    foreach (plans[c]) begin
      want.code_count = counts[c];
      set_cfg(want);
      src = new(c, longint'(seed) * 19 + c);
      src.data_on = 0;
      pending.push_back(src.next());
      for (int w = 0; w < plans[c].len(); w++) begin
        for (int j = 0; j < 4; j++) begin
          lock_in_t item;
          real      gain;
          case (plans[c][w])
            "L": gain = (j % 2 == 1) ? 0.1 : 1.0;
            "M": gain = (j % 2 == 1) ? 0.5 : 1.0;
            default: gain = 1.0;
          endcase
          src.amplitude = 1048576.0 * gain;
          item = src.next();
          pending.push_back(item);
        end
      end
      src.amplitude = 1048576.0;
      pending.push_back(src.next());
      wait_idle();
    end

    // result 4w + 5 is the first after window w
    foreach (index[c]) begin
      index[c] = 0;
    end
    checks = 0;
    foreach (seen[k]) begin
      int c;
      int w;
      c = int'(seen[k].chan);
      if (index[c] >= 5 && (index[c] - 5) % 4 == 0) begin
        w = (index[c] - 5) / 4;
        if (w < expects[c].len()) begin
          if (int'(seen[k].flags.code_lock) != int'(expects[c][w] == "1")) begin
            fail($sformatf(
                 "count %0d, windows %s: code lock %0d after window %0d, want %s",
                 counts[c],
                 plans[c],
                 seen[k].flags.code_lock,
                 w,
                 expects[c].substr(
                     w, w
                 )
                 ));
          end
          checks++;
        end
      end
      index[c]++;
    end
    foreach (model.windows[k]) begin
      $display("channel %0d window c/n0 %0.2f dB-Hz", model.windows[k].chan,
               real'(model.windows[k].cn0) / 256.0);
    end
    windows = 0;
    foreach (plans[c]) begin
      windows += plans[c].len();
    end
    $display("%0d code lock flags checked", checks);
    if (checks != windows) begin
      fail($sformatf("%0d code lock flags checked, want %0d", checks, windows));
    end
  endtask

  // a dump of channel c taken by the input register and kept there for at least three cycles
  task automatic wait_held(int c);
    int     waiting;
    longint limit;
    waiting = 0;
    limit = cycle + 2000;
    while (waiting < 3) begin
      @(negedge clk);
      #2;
      waiting = (held.size() != 0 && int'(held[0].dump.chan) == c && !u_dut.issue) ? waiting + 1 : 0;
      if (cycle > limit) begin
        fail($sformatf("no dump of channel %0d waited in the input register", c));
      end
    end
  endtask

  // windows of 4 dumps, strong or with every other dump at a tenth of the amplitude
  task automatic push_windows(lock_source src, string plan);
    for (int w = 0; w < plan.len(); w++) begin
      for (int j = 0; j < 4; j++) begin
        src.amplitude = (plan[w] == "L" && j % 2 == 1) ? 104857.6 : 1048576.0;
        pending.push_back(src.next());
      end
    end
    src.amplitude = 1048576.0;
  endtask

  // the first result of channel c from index first on
  function automatic int first_result(int c, int first);
    for (int k = first; k < seen.size(); k++) begin
      if (int'(seen[k].chan) == c) begin
        return k;
      end
    end
    return -1;
  endfunction

  // Clears of a channel that holds code lock through a low window, that has a fresh estimate not
  // yet used, and whose next dump waits in the input register for its own C/N0 job.
  task automatic test_clear_held();
    cfg_t       want;
    lock_source src  [3];
    int         mark [4];
    int         chan [4] = '{0, 1, 2, 2};
    int         k;

    want = cfg_reset();
    want.cn0_win = 2;
    want.code_on = 40 * 256;
    want.code_off = 30 * 256;
    want.code_count = 3;
    want.pll_on = 4;
    want.pll_off = 4;
    want.bs_min = 65535;
    set_cfg(want);
    idle_percent = 0;
    foreach (src[c]) begin
      src[c] = new(c, longint'(seed) * 29 + c);
      src[c].data_on = 0;
      pending.push_back(src[c].next());
    end

    // channel 0 keeps code lock through one low window and is in PLL
    push_windows(src[0], "SSSL");
    pending.push_back(src[0].next());

    // channel 1 has the estimate of its low window written and not yet used
    push_windows(src[1], "SSSL");
    wait_idle();
    k = seen.size() - 1;
    while (k >= 0 && int'(seen[k].chan) != 0) k--;
    if (k < 0 || !seen[k].flags.code_lock || seen[k].flags.state != LockPll) begin
      fail("channel 0 is not holding code lock in PLL before its clear");
    end
    if (model.chans[0].low_count != 1 || model.chans[1].fresh != 1) begin
      fail($sformatf("low window count %0d on channel 0 and fresh flag %0d on channel 1",
                     model.chans[0].low_count, model.chans[1].fresh));
    end
    mark[0] = seen.size();
    mark[1] = seen.size();
    clear_channel(0);
    clear_channel(1);
    push_windows(src[0], "SL");
    push_windows(src[1], "S");
    wait_idle();

    // channel 2 closes a window with every other dump, so the next dump waits for the C/N0 job
    want.cn0_win = 1;
    set_cfg(want);
    for (int n = 0; n < 7; n++) begin
      pending.push_back(src[2].next());
    end
    wait_held(2);
    clear_channel(2);
    mark[2] = seen.size();
    wait_idle();
    for (int n = 0; n < 6; n++) begin
      pending.push_back(src[2].next());
    end
    wait_held(2);
    clear_channel(2);
    mark[3] = seen.size();
    wait_idle();

    // The first dump after each clear sees the cleared state. The second one shows that the C/N0
    // job of the window closed just before the clear left no estimate behind.
    foreach (mark[m]) begin
      k = first_result(chan[m], mark[m]);
      if (k < 0 || seen[k].cn0 != 0 || seen[k].flags.code_lock ||
          seen[k].flags.state != LockNone) begin
        fail($sformatf("channel %0d after its clear: %s", chan[m],
                       (k < 0) ? "no result" : show(seen[k])));
      end
      k = first_result(chan[m], k + 1);
      if (k < 0 || seen[k].cn0 != 0) begin
        fail($sformatf("channel %0d, second dump after its clear: %s", chan[m],
                       (k < 0) ? "no result" : show(seen[k])));
      end
    end
    $display("clears while a dump of the channel waited: %0d", clears_while_waiting);
    if (clears_while_waiting < 2) begin
      fail($sformatf("%0d clears met a waiting dump of their channel, want 2", clears_while_waiting));
    end
  endtask

  // The 1 ms C/A prompt is 2^22 and the 20 ms CL prompt ten times that, both 10 degrees off. At
  // shift 8 the CL prompt saturates I' about five times over, which reads as a phase error near 40
  // degrees, so the L2 channel shows no phase lock at either level. With the L2 extra shift of 3 the
  // scaled CL prompt is 1.25 times the C/A one and every channel holds phase lock after the filter
  // settles, the same indicator for both bands at 50 and at 85 dB-Hz.
  task automatic test_iq_band();
    cfg_t       want;
    lock_source src             [4];
    int         extra           [2] = '{0, 3};
    real        level           [4] = '{85.0, 85.0, 50.0, 50.0};
    int         settle;
    int         dumps;
    int         locks           [8];
    int         index           [8];

    settle = 20;
    dumps  = 60;
    want = cfg_reset();
    want.bs_min = 65535;
    want.iq_extra_sync = 4;
    foreach (extra[pass]) begin
      want.iq_extra_l2 = extra[pass];
      set_cfg(want);
      for (int k = 0; k < 4; k++) begin
        src[k] = new(4 * pass + k, longint'(seed) * 23 + 4 * pass + k);
        src[k].phase = 10.0 / 360.0;
        src[k].amplitude = 4194304.0;
        if (k % 2 == 1) begin
          src[k].mode = ModeCl;
          src[k].data_on = 0;
          src[k].amplitude = 41943040.0;
          src[k].periods = 10;
        end
        src[k].set_cn0(level[k]);
        src[k].periods = (k % 2 == 1) ? 20 : 1;
      end
      for (int n = 0; n < dumps; n++) begin
        for (int k = 0; k < 4; k++) begin
          pending.push_back(src[k].next());
        end
      end
      wait_idle();
    end

    foreach (locks[c]) begin
      locks[c] = 0;
      index[c] = 0;
    end
    foreach (seen[k]) begin
      int c;
      c = int'(seen[k].chan);
      if (index[c] >= settle) begin
        locks[c] += int'(seen[k].flags.phase_lock);
      end
      index[c]++;
    end
    foreach (extra[pass]) begin
      for (int k = 0; k < 4; k++) begin
        int c;
        c = 4 * pass + k;
        $display("L2 extra shift %0d: %s at %0.0f dB-Hz, phase lock on %0d of the last %0d dumps",
                 extra[pass], (k % 2 == 1) ? "CL, 20 ms" : "C/A, 1 ms", level[k], locks[c],
                 dumps - settle);
        if (index[c] != dumps) begin
          fail($sformatf("channel %0d gave %0d results", c, index[c]));
        end
      end
    end
    if (locks[0] != dumps - settle || locks[2] != dumps - settle) begin
      fail("a C/A channel lost phase lock at the reset shifts");
    end
    if (locks[1] != 0) begin
      fail("the saturated CL prompt showed phase lock at 85 dB-Hz");
    end
    for (int k = 4; k < 8; k++) begin
      if (locks[k] != dumps - settle) begin
        fail($sformatf("channel %0d lost phase lock with the L2 extra shift", k));
      end
    end
  endtask

  // full-scale prompts with no shift and no filter smoothing put the filtered powers at their limits
  task automatic test_extreme();
    cfg_t want;
    want = cfg_reset();
    want.iq_shift = 0;
    want.pli_shift = 0;
    set_cfg(want);
    for (int n = 0; n < 64; n++) begin
      lock_in_t item;
      item = random_bits();
      item.chan = channel_t'(n % 4);
      item.mode = ModeCa;
      item.period = period_count_t'(n % 20);
      item.phase_err = '0;
      item.code_err = '0;
      item.prompt.i = (n % 8 < 6) ? AccW'(32'sh8000_0000) : AccW'(32'sh7FFF_FFFF);
      item.prompt.q = (n % 8 < 6) ? '0 : AccW'(32'sh8000_0000);
      pending.push_back(item);
    end
  endtask

  // random traffic, configurations, clears and resets against the model
  task automatic test_random();
    lock_source src    [NumChannels];
    int         active [          8];
    int         rounds;
    int         extra;
    cfg_t       want;

    if (!$value$plusargs("rounds=%d", rounds)) begin
      rounds = 6;
    end
    if (!$value$plusargs("extra=%d", extra)) begin
      extra = 0;
    end
    for (int c = 0; c < NumChannels; c++) begin
      src[c] = new(c, longint'(seed) * 31 + c);
    end
    for (int r = 0; r < rounds; r++) begin
      want.iq_shift = $urandom_range(16);
      want.pli_frac = ($urandom_range(7) == 0) ? $urandom_range(255) : $urandom_range(50, 220);
      want.pli_shift = ($urandom_range(7) == 0) ? $urandom_range(15) : $urandom_range(4);
      want.pll_on = $urandom_range(1, 12);
      want.pll_off = $urandom_range(1, 6);
      want.cn0_win = $urandom_range(1, 5);
      want.code_on = $urandom_range(0, 65535);
      want.code_off = $urandom_range(0, want.code_on);
      if ($urandom_range(3) != 0) begin
        want.code_on  = $urandom_range(0, 9000);
        want.code_off = want.code_on / 2;
      end
      want.slip_thr = $urandom_range(0, 40000);
      want.bs_min = $urandom_range(1, 30);
      want.bs_margin = $urandom_range(1, 5);
      want.bs_int_len = 20;
      want.code_count = $urandom_range(1, 3);
      if (extra) begin
        want.iq_extra_l2   = $urandom_range(4);
        want.iq_extra_sync = $urandom_range(4);
      end
      set_cfg(want);
      idle_percent = $urandom_range(0, 80);
      for (int c = 0; c < NumChannels; c++) begin
        src[c].periods = 1;
        src[c].mode = $urandom_range(1) ? ModeCa : chan_mode_e'($urandom_range(1, 5));
        src[c].bit_edge = $urandom_range(19);
        src[c].freq = ($urandom_range(3) == 0) ? 0.02 : 0.0;
        src[c].amplitude = ($urandom_range(7) == 0) ? real'($urandom_range(1, 1 << 30)) :
            $pow(2.0, want.iq_shift + 8 + 6.0 * $urandom_range(1000) / 1000.0);
        src[c].set_cn0(30.0 + real'($urandom_range(30)));
      end
      for (int k = 0; k < 8; k++) begin
        active[k] = $urandom_range(NumChannels - 1);
      end
      for (int n = 0; n < 2000; n++) begin
        int c;
        c = active[$urandom_range(7)];
        if ($urandom_range(19) == 0) begin
          pending.push_back(random_dump(c));
        end else begin
          lock_in_t item;
          item = src[c].next();
          if ($urandom_range(150) == 0) begin
            src[c].mode = ($urandom_range(1)) ? ModeCl : ModeClVerify;
          end
          if ($urandom_range(100) == 0) begin
            src[c].step_pending = 0.25;
          end
          pending.push_back(item);
        end
        if ($urandom_range(100) == 0) begin
          case ($urandom_range(
              2
          ))
            0: clear_channel($urandom_range(NumChannels - 1));
            1: clear_channel((pending.size() != 0) ? int'(pending[0].chan) : 0);
            default: clear_channel(last_chan);
          endcase
        end
        if ($urandom_range(300) == 0) begin
          reg_write(16'h0A00 + 16'(4 * $urandom_range(7)), $urandom());
        end
        if ($urandom_range(30) == 0) begin
          @(negedge clk);
        end
      end
      if (r == rounds / 2) begin
        repeat ($urandom_range(20, 200)) @(negedge clk);
        apply_reset($urandom_range(1, 5));
        reg_read(16'h0A00);
      end
      wait_idle();
    end
  endtask

  // how often each outcome was seen
  function automatic void summarize();
    int counts[string];
    counts["phase_lock"] = 0;
    counts["code_lock"] = 0;
    counts["fll"] = 0;
    counts["pll"] = 0;
    counts["slip"] = 0;
    counts["align"] = 0;
    counts["cn0_set"] = 0;
    foreach (seen[k]) begin
      counts["phase_lock"] += int'(seen[k].flags.phase_lock);
      counts["code_lock"] += int'(seen[k].flags.code_lock);
      counts["fll"] += int'(seen[k].flags.state == LockFll);
      counts["pll"] += int'(seen[k].flags.state == LockPll);
      counts["slip"] += int'(seen[k].flags.slip);
      counts["align"] += int'(seen[k].align_valid);
      counts["cn0_set"] += int'(seen[k].cn0 != 0);
    end
    foreach (counts[name]) begin
      $display("results with %s: %0d", name, counts[name]);
    end
    $display("clears with a dump of the channel: %0d, with the channel in flight: %0d",
             clears_with_dump, clears_in_flight);
  endfunction

  initial begin
    rst_n = 1'b0;
    model = new();
    cfg = cfg_reset();
    idle_percent = 20;
    last_accept = 0;
    checked = 0;
    clears_with_dump = 0;
    clears_in_flight = 0;
    clears_while_waiting = 0;
    foreach (accept_cycle[c]) begin
      accept_cycle[c] = -1000;
    end
    if (!$value$plusargs("verbose=%d", verbose)) begin
      verbose = 1'b0;
    end
    model.verbose = verbose;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) begin
      watchdog_limit = 2_000_000;
    end

    repeat (3) @(negedge clk);
    #2;
    rst_n = 1'b1;

    case (test_name)
      "regs": test_regs();
      "lock": test_lock();
      "cn0": test_cn0();
      "bitsync": test_bitsync();
      "random": test_random();
      "extreme": test_extreme();
      "cl_range": test_cl_range();
      "code_count": test_code_count();
      "iq_band": test_iq_band();
      "clear_held": test_clear_held();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_idle();

    if (checked == 0 && test_name != "regs") begin
      fail("no results checked");
    end
    summarize();
    $display("TEST PASSED tb_lock %s seed %0d, %0d results checked", test_name, seed, checked);
    $finish;
  end

endmodule
