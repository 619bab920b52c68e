module tb_regs;
  import hwk_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned MaxLatency = 6;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;

  typedef enum int unsigned {
    ToTarget,
    ToLocal,
    ToError
  } route_e;

  // one register access as seen on the axi4-lite port
  class axil_txn;
    bit                     write;
    logic            [15:0] addr;
    logic            [31:0] data;
    logic            [ 3:0] strb;
    longint unsigned        accepted;
    bit                     checked;
    bit                     routed;
    logic            [ 1:0] target_resp;
    logic            [31:0] target_data;

    function string show();
      return $sformatf("%s 0x%04h data 0x%08h strb %b", write ? "write" : "read", addr, data, strb);
    endfunction
  endclass

  // address map written from the specification
  class reg_map;
    static function route_e route(logic [15:0] addr, bit write, logic [3:0] strb,
                                  output int unsigned target);
      target = 0;
      if (addr[1:0] != 0 || (write && strb != 4'hF)) return ToError;
      if (addr < 16'h0100) return ToLocal;
      if (addr < 16'h0400) begin
        target = RegSched;
      end else if (addr < 16'h0600) begin
        target = RegSp;
      end else if (addr < 16'h0700) begin
        target = RegMeas;
      end else if (addr < 16'h0800) begin
        target = RegDma;
      end else if (addr < 16'h1000) begin
        target = RegBe;
      end else if (addr < 16'h2000) begin
        target = RegAcq;
      end else if (addr < 16'h2A00) begin
        target = RegMeas;
      end else begin
        return ToError;
      end
      return ToTarget;
    endfunction

    // behaviour of the modelled targets
    static function bit target_error(logic [15:0] addr);
      return addr[5:2] == 4'hF;
    endfunction

    static function logic [31:0] target_init(int unsigned target, logic [15:0] addr);
      return (32'(addr) * 32'h9E37_79B1) ^ 32'(target);
    endfunction
  endclass

  logic clk;
  logic rst_n = 1'b1;
  int unsigned seed;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // dut ports
  logic     [             15:0] awaddr;
  logic                         awvalid;
  logic                         awready;
  logic     [             31:0] wdata;
  logic     [              3:0] wstrb;
  logic                         wvalid;
  logic                         wready;
  logic     [              1:0] bresp;
  logic                         bvalid;
  logic                         bready;
  logic     [             15:0] araddr;
  logic                         arvalid;
  logic                         arready;
  logic     [             31:0] rdata;
  logic     [              1:0] rresp;
  logic                         rvalid;
  logic                         rready;
  reg_req_t [NumRegTargets-1:0] target_req;
  reg_rsp_t [NumRegTargets-1:0] target_rsp;
  irq_vec_t                     irq_events;
  irq_vec_t                     irq_random;
  irq_vec_t                     irq_directed;

  assign irq_events = irq_random | irq_directed;
  logic          irq;
  sample_index_t sample_index;
  block_t        round;

  hwk_regs_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awprot_i (3'b000),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arprot_i (3'b000),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .target_req_o    (target_req),
      .target_rsp_i    (target_rsp),
      .irq_events_i    (irq_events),
      .irq_o           (irq),
      .sample_index_i  (sample_index),
      .round_i         (round)
  );

  function automatic void fail(string msg);
    $display("TEST FAILED %s (cycle %0d)", msg, cycle);
    $fatal(1, "%s", msg);
  endfunction

  int unsigned resets = 0;

  always @(negedge rst_n) resets++;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog");
  end

  // stimulus settings
  int unsigned        valid_gap = 3;
  int unsigned        ready_gap = 3;
  int unsigned        event_rate = 0;
  bit                 status_writes = 1'b0;

  // targets

  logic        [31:0] target_mem           [NumRegTargets] [logic [15:0]];
  int unsigned        target_served        [NumRegTargets];

  for (genvar t = 0; t < NumRegTargets; t++) begin : g_target
    initial begin
      target_rsp[t] = '0;
      forever begin
        reg_req_t req;
        @(posedge clk);
        target_rsp[t] <= '0;
        if (rst_n && target_req[t].valid) begin
          int unsigned latency;
          int unsigned resets_before;
          resets_before = resets;
          req = target_req[t];
          if (!target_mem[t].exists(req.addr))
            target_mem[t][req.addr] = reg_map::target_init(t, req.addr);
          if (req.write && !reg_map::target_error(req.addr)) target_mem[t][req.addr] = req.wdata;
          latency = $urandom_range(1, MaxLatency);
          repeat (latency - 1) begin
            @(posedge clk);
            if (target_req[t].valid) fail($sformatf("target %0d got a request while busy", t));
          end
          if (rst_n && resets == resets_before) begin
            reg_rsp_t rsp;
            rsp = '0;
            rsp.ready = 1'b1;
            rsp.error = reg_map::target_error(req.addr);
            if (!req.write) rsp.rdata = target_mem[t][req.addr];
            target_served[t]++;
            target_rsp[t] <= rsp;
          end
        end
      end
    end
  end

  // driver

  axil_txn aw_queue[$];
  axil_txn w_queue[$];
  axil_txn ar_queue[$];
  int unsigned writes_sent;
  int unsigned reads_sent;

  // drivers change their outputs just after the falling edge
  task automatic drive_aw();
    int unsigned epoch = resets;
    @(negedge clk);
    while (aw_queue.size() > 0 && rst_n && epoch == resets) begin
      axil_txn txn;
      txn = aw_queue.pop_front();
      repeat ($urandom_range(0, valid_gap)) @(negedge clk);
      if (epoch != resets) break;
      awvalid = 1'b1;
      awaddr  = txn.addr;
      #1;
      while (!awready && rst_n && epoch == resets) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      awvalid = 1'b0;
      awaddr  = 16'($urandom);
    end
    awvalid = 1'b0;
  endtask

  task automatic drive_w();
    int unsigned epoch = resets;
    @(negedge clk);
    while (w_queue.size() > 0 && rst_n && epoch == resets) begin
      axil_txn txn;
      txn = w_queue.pop_front();
      repeat ($urandom_range(0, valid_gap)) @(negedge clk);
      if (epoch != resets) break;
      wvalid = 1'b1;
      wdata  = txn.data;
      wstrb  = txn.strb;
      #1;
      while (!wready && rst_n && epoch == resets) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      wvalid = 1'b0;
      wdata  = $urandom;
    end
    wvalid = 1'b0;
  endtask

  task automatic drive_ar();
    int unsigned epoch = resets;
    @(negedge clk);
    while (ar_queue.size() > 0 && rst_n && epoch == resets) begin
      axil_txn txn;
      txn = ar_queue.pop_front();
      repeat ($urandom_range(0, valid_gap)) @(negedge clk);
      if (epoch != resets) break;
      arvalid = 1'b1;
      araddr  = txn.addr;
      #1;
      while (!arready && rst_n && epoch == resets) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      arvalid = 1'b0;
      araddr  = 16'($urandom);
    end
    arvalid = 1'b0;
  endtask

  always @(posedge clk) begin
    bready <= ($urandom_range(0, ready_gap) == 0);
    rready <= ($urandom_range(0, ready_gap) == 0);
    irq_random <= '0;
    if (event_rate != 0) begin
      irq_vec_t fired;
      for (int k = 0; k < IrqW; k++) begin
        fired[k] = ($urandom_range(0, event_rate) == 0);
      end
      irq_random <= fired;
    end
    sample_index <= sample_index + (($urandom_range(
        0, 3
    ) == 0) ? 64'h1_0000_0000 : 64'h0) + 64'($urandom_range(
        0, 3
    ));
    round <= round + (($urandom_range(
        0, 7
    ) == 0) ? 56'h1_0000_0000 : 56'h0) + 56'($urandom_range(
        0, 1
    ));
  end

  function automatic axil_txn random_txn(bit write);
    axil_txn txn = new();
    int unsigned pick = $urandom_range(0, 99);
    logic [15:0] bases[7] = '{16'h0100, 16'h0400, 16'h0600, 16'h0700, 16'h0800, 16'h1000, 16'h2000};
    txn.write = write;
    txn.data  = $urandom;
    txn.strb  = 4'hF;
    if (pick < 60) begin
      txn.addr = bases[$urandom_range(0, 6)] + 16'(4 * $urandom_range(0, 17));
    end else if (pick < 75) begin
      logic [15:0] local_addrs[9] = '{
          16'h00,
          16'h10,
          16'h14,
          16'h20,
          16'h24,
          16'h28,
          16'h2C,
          16'h04,
          16'hFC
      };
      txn.addr = local_addrs[$urandom_range(0, 8)];
      if (write && txn.addr == 16'h10 && !status_writes) txn.addr = 16'h14;
    end else if (pick < 82) begin
      txn.addr = 16'($urandom_range(16'h2A00, 16'hFFFF)) & 16'hFFFC;
    end else if (pick < 90) begin
      txn.addr = bases[$urandom_range(0, 6)] + 16'($urandom_range(1, 3));
    end else if (pick < 95) begin
      txn.addr = 16'h0300 - 16'(4 * $urandom_range(0, 3)) + 16'h0100 * 16'($urandom_range(0, 2));
    end else begin
      txn.addr = bases[$urandom_range(0, 6)];
      if (write) txn.strb = 4'($urandom_range(0, 14));
    end
    if (!write) txn.data = '0;
    return txn;
  endfunction

  // monitor and scoreboard

  axil_txn pend_aw[$];
  axil_txn pend_w[$];
  axil_txn service[$];
  axil_txn b_wait[$];
  axil_txn r_wait[$];
  int unsigned target_ptr;
  int unsigned model_ptr;
  int unsigned responses;

  irq_vec_t  model_enable;
  irq_vec_t  events_seen;
  irq_vec_t  events_hist[longint unsigned];
  sample_index_t index_hist[longint unsigned];
  block_t    round_hist[longint unsigned];
  logic [31:0] index_hi_allowed[$];
  logic [31:0] round_hi_allowed[$];
  logic [31:0] model_mem[NumRegTargets][logic [15:0]];

  function automatic void model_reset();
    pend_aw.delete();
    pend_w.delete();
    service.delete();
    b_wait.delete();
    r_wait.delete();
    target_ptr = 0;
    model_ptr = 0;
    model_enable = '0;
    events_seen = '0;
    index_hi_allowed = '{32'h0};
    round_hi_allowed = '{32'h0};
  endfunction

  // check one response against the model, after all earlier services took effect
  function automatic void model_response(axil_txn txn, logic [1:0] resp, logic [31:0] data);
    int unsigned        target;
    route_e             where;
    logic        [ 1:0] expected_resp;
    logic        [31:0] expected_data;
    expected_resp = Okay;
    expected_data = '0;
    where = reg_map::route(txn.addr, txn.write, txn.strb, target);
    if (where == ToError) begin
      expected_resp = SlvErr;
    end else if (where == ToTarget) begin
      if (!txn.routed) fail($sformatf("%s answered without reaching its target", txn.show()));
      expected_resp = txn.target_resp;
      expected_data = txn.target_data;
    end else begin
      case (txn.addr)
        16'h00: begin
          expected_resp = txn.write ? SlvErr : Okay;
          expected_data = txn.write ? 32'h0 : 32'h484B_4731;
        end
        16'h10: begin
          if (!txn.write && !status_writes) begin
            irq_vec_t low;
            irq_vec_t high;
            low  = events_hist.exists(txn.accepted - 1) ? events_hist[txn.accepted-1] : '0;
            high = events_seen;
            if ((data[IrqW-1:0] & low) != low || (data[IrqW-1:0] & ~high) != 0 || data[31:IrqW] != 0) begin
              fail($sformatf("IRQ_STATUS read 0x%08h outside 0x%04h..0x%04h", data, low, high));
            end
          end
          expected_data = txn.write ? 32'h0 : data;
        end
        16'h14: begin
          if (txn.write) begin
            model_enable = txn.data[IrqW-1:0];
          end else begin
            expected_data = 32'(model_enable);
          end
        end
        16'h20, 16'h28: begin
          if (txn.write) begin
            expected_resp = SlvErr;
          end else begin
            logic [31:0] allowed[$];
            for (longint unsigned c = txn.accepted; c <= cycle; c++) begin
              logic [63:0] value;
              value = (txn.addr == 16'h20) ? index_hist[c] : 64'(round_hist[c]);
              if (value[31:0] == data) allowed.push_back(value[63:32]);
            end
            if (allowed.size() == 0)
              fail($sformatf(
                   "%s low word 0x%08h never seen",
                   txn.addr == 16'h20 ? "SAMPLE_INDEX" : "ROUND",
                   data
                   ));
            if (txn.addr == 16'h20) index_hi_allowed = allowed;
            else round_hi_allowed = allowed;
            expected_data = data;
          end
        end
        16'h24, 16'h2C: begin
          if (txn.write) begin
            expected_resp = SlvErr;
          end else begin
            logic [31:0] allowed[$];
            allowed = (txn.addr == 16'h24) ? index_hi_allowed : round_hi_allowed;
            if (!(data inside {allowed}))
              fail($sformatf("high word 0x%08h not captured by the low-word read", data));
            expected_data = data;
          end
        end
        default: expected_resp = SlvErr;
      endcase
    end
    if (resp !== expected_resp || (!txn.write && data !== expected_data)) begin
      fail($sformatf(
           "%s answered %b 0x%08h, expected %b 0x%08h",
           txn.show(),
           resp,
           data,
           expected_resp,
           expected_data
           ));
    end
    responses++;
  endfunction

  function automatic void settle_until(axil_txn txn, logic [1:0] resp, logic [31:0] data);
    while (model_ptr < service.size()) begin
      axil_txn next = service[model_ptr];
      model_ptr++;
      if (next == txn) begin
        model_response(txn, resp, data);
        return;
      end
      if (!next.checked)
        fail($sformatf("%s answered before the earlier %s", txn.show(), next.show()));
    end
    fail($sformatf("response for %s that was never accepted", txn.show()));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      // The entry register may start low, so the flops behind it can hold random values until
      // the first clock edge in reset clears them.
      if (cycle > 0 && (awready || wready || arready || bvalid || rvalid || irq)) begin
        fail("port active during reset");
      end
      model_reset();
    end else begin
      events_seen = events_seen | irq_events;
      events_hist[cycle] = events_seen;
      index_hist[cycle] = sample_index;
      round_hist[cycle] = round;

      // complete writes go before a read accepted in the same cycle
      if (awvalid && awready) begin
        axil_txn txn;
        txn = new();
        txn.write = 1'b1;
        txn.addr = awaddr;
        pend_aw.push_back(txn);
      end
      if (wvalid && wready) begin
        axil_txn txn;
        txn = new();
        txn.data = wdata;
        txn.strb = wstrb;
        pend_w.push_back(txn);
      end
      while (pend_aw.size() > 0 && pend_w.size() > 0) begin
        axil_txn txn;
        axil_txn data;
        txn = pend_aw.pop_front();
        data = pend_w.pop_front();
        txn.data = data.data;
        txn.strb = data.strb;
        txn.accepted = cycle;
        service.push_back(txn);
        b_wait.push_back(txn);
      end
      if (arvalid && arready) begin
        axil_txn txn;
        txn = new();
        txn.write = 1'b0;
        txn.addr = araddr;
        txn.strb = 4'hF;
        txn.accepted = cycle;
        service.push_back(txn);
        r_wait.push_back(txn);
      end

      // target bus carries the routed accesses in acceptance order
      for (int t = 0; t < NumRegTargets; t++) begin
        if (target_req[t].valid) begin
          axil_txn txn;
          int unsigned expected_target;
          while (target_ptr < service.size() && reg_map::route(
              service[target_ptr].addr,
              service[target_ptr].write,
              service[target_ptr].strb,
              expected_target
          ) != ToTarget) begin
            target_ptr++;
          end
          if (target_ptr >= service.size())
            fail($sformatf("unexpected request to target %0d at 0x%04h", t, target_req[t].addr));
          txn = service[target_ptr];
          target_ptr++;
          void'(reg_map::route(txn.addr, txn.write, txn.strb, expected_target));
          if (expected_target != t || target_req[t].addr != txn.addr || target_req[t].write != txn.write ||
              (txn.write && (target_req[t].wdata != txn.data || target_req[t].wstrb != txn.strb))) begin
            fail($sformatf(
                 "target %0d got 0x%04h write %b, expected %s on target %0d",
                 t,
                 target_req[t].addr,
                 target_req[t].write,
                 txn.show(),
                 expected_target
                 ));
          end

          // the modelled target answers from its registers as they are now
          txn.routed = 1'b1;
          txn.target_resp = Okay;
          txn.target_data = '0;
          if (!model_mem[t].exists(txn.addr))
            model_mem[t][txn.addr] = reg_map::target_init(t, txn.addr);
          if (reg_map::target_error(txn.addr)) begin
            txn.target_resp = SlvErr;
          end else if (txn.write) begin
            model_mem[t][txn.addr] = txn.data;
          end else begin
            txn.target_data = model_mem[t][txn.addr];
          end
        end
      end

      // responses
      if (bvalid && bready) begin
        if (b_wait.size() == 0) fail("write response without a write");
        b_wait[0].checked = 1'b1;
        settle_until(b_wait.pop_front(), bresp, 32'h0);
      end
      if (rvalid && rready) begin
        if (r_wait.size() == 0) fail("read response without a read");
        r_wait[0].checked = 1'b1;
        settle_until(r_wait.pop_front(), rresp, rdata);
      end
    end
  end

  // sequences

  task automatic traffic(int unsigned count, bit with_reset);
    int unsigned reset_at;
    for (int n = 0; n < count; n++) begin
      axil_txn txn;
      txn = random_txn($urandom_range(0, 1));
      if (txn.write) begin
        aw_queue.push_back(txn);
        w_queue.push_back(txn);
        writes_sent++;
      end else begin
        ar_queue.push_back(txn);
        reads_sent++;
      end
    end
    reset_at = $urandom_range(20, 10 * count);
    fork
      drive_aw();
      drive_w();
      drive_ar();
      if (with_reset) begin
        repeat (reset_at) @(negedge clk);
        #1 rst_n = 1'b0;
        repeat ($urandom_range(1, 5)) @(negedge clk);
        #1 rst_n = 1'b1;
      end
    join
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    repeat (50) @(posedge clk);
    if (b_wait.size() != 0 || r_wait.size() != 0 || pend_aw.size() != 0 || pend_w.size() != 0) begin
      fail($sformatf("%0d writes and %0d reads unanswered", b_wait.size(), r_wait.size()));
    end
  endtask

  task automatic single(bit write, logic [15:0] addr, logic [31:0] data,
                        output logic [31:0] result);
    axil_txn txn = new();
    txn.write = write;
    txn.addr  = addr;
    txn.data  = data;
    txn.strb  = 4'hF;
    if (write) begin
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
      fork
        drive_aw();
        drive_w();
      join
      while (!(bvalid && bready)) @(posedge clk);
      result = {30'h0, bresp};
    end else begin
      ar_queue.push_back(txn);
      drive_ar();
      while (!(rvalid && rready)) @(posedge clk);
      result = rdata;
    end
    @(posedge clk);
  endtask

  // sticky causes, clears and enables
  task automatic irq_checks();
    logic [31:0] result;
    irq_vec_t enable;
    event_rate = 0;
    status_writes = 1'b1;
    @(posedge clk);
    irq_directed <= '0;
    repeat (5) @(posedge clk);
    single(1'b1, 16'h10, 32'hFFFF, result);
    single(1'b0, 16'h10, 0, result);
    if (result != 0) fail($sformatf("IRQ_STATUS 0x%08h after clearing all", result));
    for (int trial = 0; trial < 40; trial++) begin
      irq_vec_t pulse;
      irq_vec_t held;
      irq_vec_t expected;
      irq_vec_t clear;
      enable = irq_vec_t'($urandom);
      single(1'b1, 16'h14, 32'(enable), result);
      pulse = irq_vec_t'($urandom) & irq_vec_t'($urandom);
      @(posedge clk);
      irq_directed <= pulse;
      @(posedge clk);
      irq_directed <= '0;
      repeat (3) @(posedge clk);
      single(1'b0, 16'h10, 0, result);
      expected = pulse | events_seen_since_clear;
      if (result[IrqW-1:0] != expected)
        fail($sformatf("IRQ_STATUS 0x%04h, expected 0x%04h", result, expected));
      if (irq !== |(expected & enable))
        fail($sformatf("irq_o %b with status 0x%04h enable 0x%04h", irq, expected, enable));

      // clear some causes while others keep firing every cycle
      clear = irq_vec_t'($urandom);
      held  = irq_vec_t'($urandom) & clear;
      fork
        single(1'b1, 16'h10, 32'(clear), result);
        begin
          for (int c = 0; c < 40; c++) begin
            irq_directed <= held;
            @(posedge clk);
          end
        end
      join
      irq_directed <= '0;
      repeat (3) @(posedge clk);
      single(1'b0, 16'h10, 0, result);
      expected = (expected & ~clear) | held;
      if (result[IrqW-1:0] != expected)
        fail($sformatf(
             "IRQ_STATUS 0x%04h after clear 0x%04h with events 0x%04h, expected 0x%04h",
             result,
             clear,
             held,
             expected
             ));
      repeat (2) @(posedge clk);
      if (irq !== |(expected & enable))
        fail($sformatf("irq_o %b with status 0x%04h enable 0x%04h", irq, expected, enable));
      events_seen_since_clear = expected;

      // an event in exactly the cycle of the clear, found from the dut's local access strobe
      clear = irq_vec_t'($urandom);
      held = irq_vec_t'($urandom) & clear;
      fork
        single(1'b1, 16'h10, 32'(clear), result);
        begin
          @(negedge clk);
          while (!(u_dut.local_access && u_dut.write_q)) @(negedge clk);
          irq_directed <= held;
          @(negedge clk);
          irq_directed <= '0;
        end
      join
      repeat (3) @(posedge clk);
      single(1'b0, 16'h10, 0, result);
      expected = (expected & ~clear) | held;
      if (result[IrqW-1:0] != expected)
        fail($sformatf(
             "IRQ_STATUS 0x%04h after clear 0x%04h with a same-cycle event 0x%04h, expected 0x%04h",
             result,
             clear,
             held,
             expected
             ));
      events_seen_since_clear = expected;
    end
  endtask

  irq_vec_t events_seen_since_clear;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    bready = 1'b0;
    rready = 1'b0;
    irq_random = '0;
    irq_directed = '0;
    sample_index = 64'($urandom) << 20;
    round = '0;
    events_seen_since_clear = '0;
    model_reset();
    repeat (4) @(negedge clk);
    #1 rst_n = 1'b1;

    for (int episode = 0; episode < 12; episode++) begin
      valid_gap  = $urandom_range(0, 4);
      ready_gap  = $urandom_range(0, 4);
      event_rate = $urandom_range(4, 60);
      traffic(300, episode % 3 == 2);
      $display("episode %0d: %0d responses checked", episode, responses);
    end

    valid_gap = 1;
    ready_gap = 1;
    irq_checks();

    $display("TEST PASSED tb_regs seed %0d: %0d writes, %0d reads sent, %0d responses checked",
             seed, writes_sent, reads_sent, responses);
    $finish;
  end

endmodule
