`include "hwk_assert.svh"

interface tb_dma_axi_if (
    input logic clk,
    input logic rst_n
);
  logic [ 3:0] awid;
  logic [39:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;

  `HWK_ASSERT(aw_stable_a, awvalid && !awready |=> awvalid && $stable
                           ({awid, awaddr, awlen, awsize, awburst, awcache, awprot}), clk, rst_n)
  `HWK_ASSERT(w_stable_a, wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}), clk,
              rst_n)
  `HWK_ASSERT(b_stable_a, bvalid && !bready |=> bvalid && $stable({bid, bresp}), clk, rst_n)
endinterface

module tb_dma;
  import hwk_pkg::*;
  import tb_dma_pkg::*;

  localparam int unsigned WatchdogCycles = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  tb_dma_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic     meas_rec_valid = 1'b0;
  record_t  meas_rec = '0;
  logic     acq_rec_valid = 1'b0;
  record_t  acq_rec = '0;
  logic     irq_meas_drop;
  logic     irq_acq_drop;
  logic     irq_meas_err;
  logic     irq_acq_err;
  reg_req_t reg_req = '0;
  reg_rsp_t reg_rsp;

  hwk_dma_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .meas_rec_valid_i(meas_rec_valid),
      .meas_rec_i      (meas_rec),
      .acq_rec_valid_i (acq_rec_valid),
      .acq_rec_i       (acq_rec),
      .m_axi_awid_o    (axi.awid),
      .m_axi_awaddr_o  (axi.awaddr),
      .m_axi_awlen_o   (axi.awlen),
      .m_axi_awsize_o  (axi.awsize),
      .m_axi_awburst_o (axi.awburst),
      .m_axi_awcache_o (axi.awcache),
      .m_axi_awprot_o  (axi.awprot),
      .m_axi_awvalid_o (axi.awvalid),
      .m_axi_awready_i (axi.awready),
      .m_axi_wdata_o   (axi.wdata),
      .m_axi_wstrb_o   (axi.wstrb),
      .m_axi_wlast_o   (axi.wlast),
      .m_axi_wvalid_o  (axi.wvalid),
      .m_axi_wready_i  (axi.wready),
      .m_axi_bid_i     (axi.bid),
      .m_axi_bresp_i   (axi.bresp),
      .m_axi_bvalid_i  (axi.bvalid),
      .m_axi_bready_o  (axi.bready),
      .irq_meas_drop_o (irq_meas_drop),
      .irq_acq_drop_o  (irq_acq_drop),
      .irq_meas_err_o  (irq_meas_err),
      .irq_acq_err_o   (irq_acq_err),
      .reg_req_i       (reg_req),
      .reg_rsp_o       (reg_rsp)
  );

  int errors = 0;

  function automatic void fail(string text);
    $display("TEST FAILED %s (cycle %0d)", text, cycle);
    errors++;
    $fatal(1);
  endfunction

  // no transfer offered while in reset
  always @(posedge clk) begin
    if (!rst_n && (axi.awvalid || axi.wvalid)) begin
      fail("valid asserted during reset");
    end
  end

  // memory slave with random backpressure and injected errors
  class axi_mem_slave;
    virtual tb_dma_axi_if        vif;
    tb_rng                       rng;
    int unsigned                 aw_ready_pct;
    int unsigned                 w_ready_pct;
    int unsigned                 b_delay_max;
    int unsigned                 error_pct;
    bit                          hold_aw;
    bit                          hold_w;
    int unsigned                 force_error  [NumRings];
    logic                 [63:0] mem[logic                [39:0]];
    logic                 [39:0] aw_addr_q    [       $];
    int unsigned                 aw_id_q      [       $];
    record_t                     w_data_q     [       $];
    record_t                     w_current;
    int unsigned                 w_beats;
    burst_t                      b_q          [NumRings]          [$];
    longint unsigned             b_time_q     [NumRings]          [$];
    burst_t                      log_q        [       $];
    int unsigned                 outstanding  [NumRings];
    int unsigned                 aw_count;
    int unsigned                 w_beat_total;
    bit                          b_busy;
    int unsigned                 b_ring;

    function new(virtual tb_dma_axi_if vif, tb_rng rng);
      this.vif = vif;
      this.rng = rng;
      aw_ready_pct = 60;
      w_ready_pct = 70;
      b_delay_max = 20;
      error_pct = 0;
      hold_aw = 0;
      hold_w = 0;
      clear();
    endfunction

    function void clear();
      aw_addr_q.delete();
      aw_id_q.delete();
      w_data_q.delete();
      w_beats = 0;
      b_busy  = 0;
      for (int r = 0; r < NumRings; r++) begin
        b_q[r].delete();
        b_time_q[r].delete();
        outstanding[r] = 0;
        force_error[r] = 0;
      end
    endfunction

    function int unsigned pending(int unsigned ring);
      return outstanding[ring];
    endfunction

    function void check_aw();
      if (vif.awid > 1) fail($sformatf("awid %0d", vif.awid));
      if (vif.awlen != 7 || vif.awsize != 3 || vif.awburst != 2'b01) begin
        fail($sformatf("burst shape len %0d size %0d burst %0d", vif.awlen, vif.awsize, vif.awburst
             ));
      end
      if (vif.awcache != 4'b0011 || vif.awprot != 3'b000) fail("awcache or awprot");
      if (vif.awaddr[5:0] != 0) fail($sformatf("unaligned burst %h", vif.awaddr));
      if (vif.awaddr[11:0] + 12'd63 < vif.awaddr[11:0]) fail("burst crosses 4 KB");
    endfunction

    // pair AW and W in order, answer and log
    function void complete();
      burst_t burst;
      while (aw_addr_q.size() > 0 && w_data_q.size() > 0) begin
        burst.id   = aw_id_q.pop_front();
        burst.addr = aw_addr_q.pop_front();
        burst.data = w_data_q.pop_front();
        burst.resp = RespOkay;
        if (force_error[burst.id] > 0) begin
          force_error[burst.id]--;
          burst.resp = rng.chance(50) ? RespSlverr : RespDecerr;
        end else if (error_pct > 0 && rng.chance(error_pct)) begin
          burst.resp = rng.chance(50) ? RespSlverr : RespDecerr;
        end
        if (burst.resp == RespOkay) begin
          for (int k = 0; k < RecordBeats; k++) begin
            mem[burst.addr+40'(8*k)] = burst.data[64*k+:64];
          end
        end
        log_q.push_back(burst);
        b_q[burst.id].push_back(burst);
        b_time_q[burst.id].push_back(cycle + rng.below(b_delay_max + 1));
      end
    endfunction

    task automatic step();
      if (!vif.rst_n) begin
        clear();
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.bvalid  <= 1'b0;
        return;
      end

      if (vif.awvalid && vif.awready) begin
        check_aw();
        aw_addr_q.push_back(vif.awaddr);
        aw_id_q.push_back(vif.awid);
        outstanding[vif.awid]++;
        aw_count++;
        if (outstanding[vif.awid] > 4)
          fail($sformatf("ring %0d has %0d bursts outstanding", vif.awid, outstanding[vif.awid]));
      end

      if (vif.wvalid && vif.wready) begin
        if (vif.wstrb != 8'hFF) fail("partial strobe");
        if (vif.wlast != (w_beats == RecordBeats - 1))
          fail($sformatf("wlast %0d on beat %0d", vif.wlast, w_beats + 1));
        w_current[64*w_beats+:64] = vif.wdata;
        w_beats++;
        w_beat_total++;
        if (w_beats == RecordBeats) begin
          w_data_q.push_back(w_current);
          w_beats = 0;
        end
      end

      if (vif.bvalid && vif.bready) begin
        void'(b_q[b_ring].pop_front());
        void'(b_time_q[b_ring].pop_front());
        outstanding[b_ring]--;
        b_busy = 0;
      end

      complete();

      vif.awready <= !hold_aw && rng.chance(aw_ready_pct);
      vif.wready  <= !hold_w && rng.chance(w_ready_pct);

      // the response order between the two ids is random
      if (!b_busy) begin
        int unsigned first;
        first = rng.below(NumRings);
        for (int n = 0; n < NumRings; n++) begin
          int unsigned r;
          r = (first + n) % NumRings;
          if (!b_busy && b_q[r].size() > 0 && b_time_q[r][0] <= cycle) begin
            b_busy = 1;
            b_ring = r;
            vif.bid   <= 4'(r);
            vif.bresp <= b_q[r][0].resp;
          end
        end
      end
      vif.bvalid <= b_busy;
    endtask
  endclass

  // register access over the local bus
  semaphore reg_lock = new(1);

  task automatic reg_access(bit write, logic [15:0] addr, logic [31:0] wdata, output logic error,
                            output logic [31:0] rdata);
    int unsigned wait_cycles;
    reg_lock.get(1);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata, wstrb: 4'hF};
    @(posedge clk);
    reg_req <= '0;
    wait_cycles = 0;
    while (!reg_rsp.ready) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 100) fail($sformatf("no register response at %h", addr));
    end
    error = reg_rsp.error;
    rdata = reg_rsp.rdata;
    reg_lock.put(1);
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] value, bit expect_error);
    logic error;
    logic [31:0] rdata;
    reg_access(1'b1, addr, value, error, rdata);
    if (error != expect_error) begin
      fail($sformatf(
           "write %h = %h answered error=%0d, expected %0d", addr, value, error, expect_error));
    end
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] value);
    logic error;
    reg_access(1'b0, addr, '0, error, value);
    if (error) fail($sformatf("read %h answered SLVERR", addr));
  endtask

  task automatic check_read(logic [15:0] addr, logic [31:0] expected);
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== expected) fail($sformatf("read %h = %h, expected %h", addr, value, expected));
  endtask

  // test state
  tb_rng        rng;
  axi_mem_slave slave;
  ring_model    model          [NumRings];
  int unsigned  next_seq       [NumRings];
  int unsigned  irq_err_count  [NumRings];
  int unsigned  irq_drop_count [NumRings];
  bit           producers_done;

  initial begin
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.bvalid = 1'b0;
    axi.bid = '0;
    axi.bresp = '0;
  end

  always @(posedge clk) begin
    if (slave != null) slave.step();
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (irq_meas_err) irq_err_count[0]++;
      if (irq_acq_err) irq_err_count[1]++;
      if (irq_meas_drop) irq_drop_count[0]++;
      if (irq_acq_drop) irq_drop_count[1]++;
    end
  end

  task automatic model_write(int unsigned ring, logic [15:0] offset, logic [31:0] value);
    bit refused;
    refused = model[ring].write_refused(offset, value);
    reg_write(model[ring].reg_addr(offset), value, refused);
    if (!refused) model[ring].apply_write(offset, value);
  endtask

  task automatic configure(int unsigned ring, logic [39:0] base, int unsigned size,
                           int unsigned start);
    model_write(ring, CtrlReg, 32'h6);
    model_write(ring, BaseLoReg, base[31:0]);
    model_write(ring, BaseHiReg, 32'(base[39:32]));
    model_write(ring, SizeReg, size);
    model_write(ring, RdReg, start);
    model_write(ring, CtrlReg, 32'h1);
    model[ring].last_seq = longint'(next_seq[ring]) - 1;
    model[ring].produced = 0;
    model[ring].consumed = 0;
    model[ring].errors   = 0;
    check_read(model[ring].reg_addr(WrReg), start);
  endtask

  function automatic logic [39:0] random_base(int unsigned ring, int unsigned size);
    logic [39:0] base;
    case (rng.below(
        4
    ))
      0: base = 40'h00_0000_0000;
      1: base = 40'h00_FFFF_FFFF - 40'(64 * rng.below(size));
      2: base = 40'h00_003F_FFFF - 40'(64 * rng.below(size));
      default: base = 40'(rng.next64());
    endcase
    base[5:0] = '0;
    base[38] = ring[0];
    base[37:36] = 2'b00;
    return base;
  endfunction

  // producer of one ring: bursts of back-to-back records with random gaps
  task automatic produce(int unsigned ring, int unsigned count, int unsigned burst_max,
                         int unsigned gap_max);
    int unsigned sent;
    sent = 0;
    while (sent < count) begin
      int unsigned run;
      run = rng.range(1, burst_max);
      for (int unsigned n = 0; n < run && sent < count; n++) begin
        @(posedge clk);
        if (ring == 0) begin
          meas_rec_valid <= 1'b1;
          meas_rec <= make_record(0, next_seq[0]);
        end else begin
          acq_rec_valid <= 1'b1;
          acq_rec <= make_record(1, next_seq[1]);
        end
        next_seq[ring]++;
        model[ring].produced++;
        sent++;
      end
      @(posedge clk);
      if (ring == 0) meas_rec_valid <= 1'b0;
      else acq_rec_valid <= 1'b0;
      repeat (rng.below(gap_max)) @(posedge clk);
    end
  endtask

  // host side: take every record below the write index
  task automatic consume(int unsigned ring, bit advance_rd);
    logic [31:0] wr;
    reg_read(model[ring].reg_addr(WrReg), wr);
    if (wr >= model[ring].size)
      fail($sformatf("%s write index %0d beyond size", model[ring].name, wr));
    while (model[ring].rd != wr) begin
      record_t rec;
      longint seq;
      logic [39:0] addr;
      addr = model[ring].slot_addr(model[ring].rd);
      for (int k = 0; k < RecordBeats; k++) begin
        if (!slave.mem.exists(addr + 40'(8 * k)))
          fail($sformatf("%s slot %0d never written", model[ring].name, model[ring].rd));
        rec[64*k+:64] = slave.mem[addr+40'(8*k)];
      end
      seq = record_seq(ring, rec);
      if (seq < 0) begin
        foreach (slave.log_q[n]) begin
          if (slave.log_q[n].addr == addr)
            $display(
                "burst %0d id %0d resp %0d word0 %h",
                n,
                slave.log_q[n].id,
                slave.log_q[n].resp,
                slave.log_q[n].data[63:0]
            );
        end
        $display("slot word0 %h base %h size %0d", rec[63:0], model[ring].base, model[ring].size);
      end
      if (seq < 0)
        fail($sformatf(
             "%s slot %0d holds a record that was never produced", model[ring].name, model[ring].rd
             ));
      if (seq <= model[ring].last_seq) begin
        fail($sformatf(
             "%s slot %0d holds record %0d after record %0d",
             model[ring].name,
             model[ring].rd,
             seq,
             model[ring].last_seq
             ));
      end
      model[ring].last_seq = seq;
      model[ring].consumed++;
      model[ring].rd = (model[ring].rd + 1) % model[ring].size;
    end
    model[ring].wr = wr;
    if (advance_rd) begin
      model_write(ring, RdReg, model[ring].rd);
    end
  endtask

  // wait until nothing is outstanding at the memory for a while
  task automatic quiesce();
    int unsigned calm;
    calm = 0;
    while (calm < 64) begin
      @(posedge clk);
      if (slave.pending(0) == 0 && slave.pending(1) == 0 && !axi.awvalid && !axi.wvalid) calm++;
      else calm = 0;
    end
  endtask

  // first error burst of a ring since the ring last resumed
  function automatic int first_error_slot(int unsigned ring, int unsigned from_log);
    for (int unsigned n = from_log; n < slave.log_q.size(); n++) begin
      if (slave.log_q[n].id == ring && slave.log_q[n].resp != RespOkay) begin
        return int'((slave.log_q[n].addr - model[ring].base) >> 6);
      end
    end
    return -1;
  endfunction

  int unsigned resume_log[NumRings];

  task automatic handle_stop(int unsigned ring);
    logic [31:0] ctrl;
    int slot;
    reg_read(model[ring].reg_addr(CtrlReg), ctrl);
    if (!ctrl[1]) return;
    quiesce();
    slot = first_error_slot(ring, resume_log[ring]);
    if (slot < 0) fail($sformatf("%s stopped without an error response", model[ring].name));
    consume(ring, 1'b1);
    if (model[ring].wr != slot)
      fail($sformatf(
           "%s stopped at write index %0d, failed slot %0d", model[ring].name, model[ring].wr, slot
           ));
    model[ring].stopped = 1;
    model[ring].errors++;
    resume_log[ring] = slave.log_q.size();
    model_write(ring, CtrlReg, 32'h3);
  endtask

  task automatic host_loop(int unsigned poll_max);
    while (!producers_done) begin
      repeat (rng.range(10, poll_max)) @(posedge clk);
      for (int unsigned r = 0; r < NumRings; r++) begin
        handle_stop(r);
        consume(r, 1'b1);
      end
    end
  endtask

  task automatic finish_ring(int unsigned ring);
    logic [31:0] drops;
    quiesce();
    handle_stop(ring);
    quiesce();
    consume(ring, 1'b1);
    reg_read(model[ring].reg_addr(DropsReg), drops);
    if (model[ring].produced != model[ring].consumed + drops) begin
      fail($sformatf(
           "%s produced %0d, written %0d, dropped %0d",
           model[ring].name,
           model[ring].produced,
           model[ring].consumed,
           drops
           ));
    end
    if ((drops != 0) != (irq_drop_count[ring] != 0))
      fail($sformatf("%s drop interrupt without drops or the reverse", model[ring].name));
    if (irq_err_count[ring] != model[ring].errors) begin
      fail($sformatf(
           "%s %0d error interrupts for %0d stops",
           model[ring].name,
           irq_err_count[ring],
           model[ring].errors
           ));
    end
    $display("%s: produced %0d written %0d dropped %0d stops %0d", model[ring].name,
             model[ring].produced, model[ring].consumed, drops, model[ring].errors);
  endtask

  task automatic reset_counters();
    for (int r = 0; r < NumRings; r++) begin
      irq_err_count[r] = 0;
      irq_drop_count[r] = 0;
      resume_log[r] = slave.log_q.size();
    end
  endtask

  // random traffic on both rings
  task automatic run_traffic(int unsigned meas_count, int unsigned size_max);
    int unsigned gap_max;
    int unsigned size;
    if (!$value$plusargs("gap=%d", gap_max)) gap_max = 400;
    for (int r = 0; r < NumRings; r++) begin
      size = rng.range(2, size_max);
      configure(r, random_base(r, size), size, rng.below(size));
    end
    reset_counters();
    producers_done = 0;
    fork
      begin
        fork
          produce(0, meas_count, 40, gap_max);
          produce(1, meas_count / 8, 3, 2000);
        join
        producers_done = 1;
      end
      host_loop(300);
    join
    finish_ring(0);
    finish_ring(1);
  endtask

  // ring full with a host that does not read, then reads
  task automatic test_full_ring();
    configure(0, 40'h00_0000_1000, 4, 0);
    reset_counters();
    produce(0, 10, 1, 200);
    quiesce();
    check_read(model[0].reg_addr(WrReg), 3);
    check_read(model[0].reg_addr(DropsReg), 7);
    consume(0, 1'b1);
    produce(0, 5, 1, 200);
    quiesce();
    check_read(model[0].reg_addr(WrReg), 2);
    check_read(model[0].reg_addr(DropsReg), 9);
    consume(0, 1'b1);
    model_write(0, CtrlReg, 32'h5);
    check_read(model[0].reg_addr(DropsReg), 0);

    // the drop count is preset near its top to reach saturation
    u_dut.g_ring[0].u_ring.drops_q = 32'hFFFF_FFFC;
    produce(0, 10, 1, 50);
    quiesce();
    check_read(model[0].reg_addr(DropsReg), 32'hFFFF_FFFF);
    model_write(0, CtrlReg, 32'h5);
    check_read(model[0].reg_addr(DropsReg), 0);
    consume(0, 1'b1);
    model[0].produced = 0;
    model[0].consumed = 0;
    irq_drop_count[0] = 0;
  endtask

  // latency of one record into an idle writer, counted from the cycle with
  // meas_rec_valid high
  task automatic test_latency();
    int unsigned aw_cycles;
    int unsigned w_cycles;
    configure(0, 40'h00_5000_0000, 16, 0);
    reset_counters();
    slave.aw_ready_pct = 100;
    slave.w_ready_pct  = 100;
    quiesce();
    @(posedge clk);
    meas_rec_valid <= 1'b1;
    meas_rec <= make_record(0, next_seq[0]);
    next_seq[0]++;
    model[0].produced++;
    @(posedge clk);
    meas_rec_valid <= 1'b0;
    aw_cycles = 0;
    while (!axi.awvalid) begin
      @(posedge clk);
      aw_cycles++;
    end
    w_cycles = aw_cycles;
    while (!axi.wvalid) begin
      @(posedge clk);
      w_cycles++;
    end
    if (aw_cycles != 5 || w_cycles != 8)
      fail($sformatf("awvalid after %0d cycles and wvalid after %0d", aw_cycles, w_cycles));
    finish_ring(0);

    // back-to-back records leave as one unbroken run of W beats
    for (int n = 0; n < 4; n++) begin
      @(posedge clk);
      meas_rec_valid <= 1'b1;
      meas_rec <= make_record(0, next_seq[0]);
      next_seq[0]++;
      model[0].produced++;
    end
    @(posedge clk);
    meas_rec_valid <= 1'b0;
    while (!axi.wvalid) @(posedge clk);
    for (int beat = 0; beat < 4 * RecordBeats; beat++) begin
      if (!axi.wvalid) fail($sformatf("W idle before beat %0d of four bursts", beat));
      @(posedge clk);
    end
    finish_ring(0);
    slave.aw_ready_pct = 60;
    slave.w_ready_pct  = 70;
  endtask

  // an error drops the failed burst, the bursts behind it and the fifo contents
  task automatic test_stop();
    configure(0, 40'h00_4000_0000, 100, 0);
    reset_counters();
    slave.hold_aw = 1;
    slave.force_error[0] = 1;
    produce(0, 20, 20, 1);
    repeat (20) @(posedge clk);
    slave.hold_aw = 0;
    quiesce();
    check_read(model[0].reg_addr(CtrlReg), 32'h3);
    check_read(model[0].reg_addr(WrReg), 0);
    check_read(model[0].reg_addr(DropsReg), 20);
    if (irq_err_count[0] != 1)
      fail($sformatf("%0d error interrupts for one stop", irq_err_count[0]));
    model[0].errors = 1;
    resume_log[0]   = slave.log_q.size();
    model_write(0, CtrlReg, 32'h3);
    produce(0, 5, 5, 1);
    finish_ring(0);
    check_read(model[0].reg_addr(WrReg), 5);
  endtask

  // memory stalled: the fifo takes its capacity and drops the rest
  task automatic test_full_fifo(int unsigned ring, int unsigned depth, int unsigned count);
    int unsigned written;
    configure(ring, 40'h01_0000_0000, 1000, 0);
    reset_counters();
    slave.hold_aw = 1;
    produce(ring, count, count, 1);
    repeat (50) @(posedge clk);
    slave.hold_aw = 0;
    finish_ring(ring);
    written = model[ring].consumed;
    if (written < depth || written > depth + 4)
      fail($sformatf("%0d records kept by a %0d-record fifo", written, depth));
  endtask

  // refusals and read-back
  task automatic test_registers();
    logic error;
    logic [31:0] value;
    for (int r = 0; r < NumRings; r++) begin
      model_write(r, SizeReg, 0);
      model_write(r, SizeReg, 1);
      model_write(r, SizeReg, 65536);
      model_write(r, SizeReg, 65535);
      model_write(r, BaseLoReg, 32'h0000_0020);
      model_write(r, BaseLoReg, 32'hFFFF_FFC0);
      model_write(r, BaseHiReg, 32'h100);
      model_write(r, BaseHiReg, 32'hAB);
      model_write(r, RdReg, 65535);
      model_write(r, RdReg, 65534);
      model_write(r, SizeReg, 16);
      model_write(r, CtrlReg, 32'h1);
      model_write(r, RdReg, 5);
      model_write(r, CtrlReg, 32'h1);
      model_write(r, SizeReg, 8);
      model_write(r, BaseLoReg, 32'h40);
      model_write(r, BaseHiReg, 32'h1);
      model_write(r, RdReg, 3);
      model_write(r, RdReg, 16);
      reg_write(model[r].reg_addr(WrReg), 32'h1, 1'b1);
      reg_write(model[r].reg_addr(DropsReg), 32'h1, 1'b1);
      check_read(model[r].reg_addr(BaseLoReg), model[r].read_value(BaseLoReg));
      check_read(model[r].reg_addr(BaseHiReg), model[r].read_value(BaseHiReg));
      check_read(model[r].reg_addr(SizeReg), model[r].read_value(SizeReg));
      check_read(model[r].reg_addr(RdReg), model[r].read_value(RdReg));
      check_read(model[r].reg_addr(CtrlReg), model[r].read_value(CtrlReg));
      check_read(model[r].reg_addr(WrReg), 5);
      model_write(r, CtrlReg, 32'h0);
    end
    reg_access(1'b0, 16'h071C, '0, error, value);
    if (!error || value != 0) fail("read of an unmapped address");
    reg_access(1'b1, 16'h073C, 32'h1, error, value);
    if (!error) fail("write of an unmapped address");
    reg_access(1'b0, 16'h0702, '0, error, value);
    if (!error) fail("unaligned read");
  endtask

  // core reset while a burst is half written
  task automatic test_reset();
    logic [31:0] value;
    logic error;
    configure(0, 40'h00_2000_0000, 64, 0);
    configure(1, 40'h00_3000_0000, 8, 0);
    slave.w_ready_pct = 20;
    fork
      produce(0, 30, 10, 5);
      produce(1, 4, 2, 5);
    join_none
    while (slave.w_beats == 0) @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    disable fork;
    meas_rec_valid <= 1'b0;
    acq_rec_valid <= 1'b0;
    reg_req <= '0;
    repeat (2) @(posedge clk);
    #0.5 rst_n = 1'b1;
    slave.w_ready_pct = 70;
    for (int r = 0; r < NumRings; r++) begin
      model[r] = new(r);
    end

    // the logic leaves reset one cycle after the port, and its first cycle takes an access
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: 16'h0718, wdata: '0, wstrb: 4'hF};
    @(posedge clk);
    reg_req <= '0;
    while (!reg_rsp.ready) @(posedge clk);
    if (reg_rsp.error || reg_rsp.rdata != 0) fail("first access after reset");
    for (int r = 0; r < NumRings; r++) begin
      check_read(model[r].reg_addr(BaseLoReg), 0);
      check_read(model[r].reg_addr(BaseHiReg), 0);
      check_read(model[r].reg_addr(SizeReg), 0);
      check_read(model[r].reg_addr(WrReg), 0);
      check_read(model[r].reg_addr(RdReg), 0);
      check_read(model[r].reg_addr(DropsReg), 0);
      check_read(model[r].reg_addr(CtrlReg), 0);
    end
    reg_access(1'b0, 16'h0700, '0, error, value);
    if (error) fail("read after reset");
  endtask

  initial begin
    int unsigned seed;
    string test;
    int unsigned count;
    int unsigned size_max;

    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "traffic";
    if (!$value$plusargs("count=%d", count)) count = 600;
    if (!$value$plusargs("size_max=%d", size_max)) size_max = 256;
    rng   = new(seed);
    slave = new(axi, rng);
    void'($value$plusargs("aw_ready=%d", slave.aw_ready_pct));
    void'($value$plusargs("w_ready=%d", slave.w_ready_pct));
    void'($value$plusargs("b_delay=%d", slave.b_delay_max));
    void'($value$plusargs("error_pct=%d", slave.error_pct));
    for (int r = 0; r < NumRings; r++) begin
      model[r] = new(r);
      next_seq[r] = 0;
    end
    $display("tb_dma test %s seed %0d", test, seed);

    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    case (test)
      "traffic": run_traffic(count, size_max);
      "full": begin
        test_latency();
        test_full_ring();
        test_stop();
        test_full_fifo(0, 64, 100);
        test_full_fifo(1, 8, 20);
      end
      "registers": test_registers();
      "reset": begin
        run_traffic(count / 4, size_max);
        test_reset();
        run_traffic(count / 4, size_max);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (errors == 0) begin
      $display("TEST PASSED tb_dma %s seed %0d, %0d bursts", test, seed, slave.log_q.size());
    end
    $finish;
  end

endmodule
