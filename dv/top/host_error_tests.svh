  // refused writes, reads that fail, acquisition ring faults and a reset during an access
  /* verilator lint_off IMPURE */
  task automatic expect_unchanged(logic [15:0] addr, logic [31:0] data, logic [31:0] want,
                                  string what);
    /*verilator no_inline_task*/
    expect_write(addr, data, RespSlverr, what);
    expect_read(addr, '1, want, RespOkay, {what, ", value after"});
  endtask

  task automatic expect_irq(logic [31:0] want_status, logic want_line, string what);
    /*verilator no_inline_task*/
    expect_read(RegIrqStatus, 32'h7FF, want_status, RespOkay, what);
    wait_cycles(4);
    if (irq !== want_line) note_error($sformatf("%s: irq_o %b, expected %b", what, irq, want_line));
  endtask

  task automatic expect_acq_ring(logic [31:0] want_wr, logic [31:0] want_drops,
                                 logic [31:0] want_stopped, string what);
    /*verilator no_inline_task*/
    expect_read(RegAcqWr, '1, want_wr, RespOkay, {what, ", ACQ_WR"});
    expect_read(RegAcqDrops, '1, want_drops, RespOkay, {what, ", ACQ_DROPS"});
    expect_read(RegAcqCtrl, 32'h2, want_stopped, RespOkay, {what, ", ACQ_CTRL stopped"});
  endtask

  task automatic run_search(int unsigned count, acq_record_t want, string what);
    /*verilator no_inline_task*/
    longint cycles;
    expect_write(RegAcqStart, 32'd1, RespOkay, what);
    wait_search_done(200_000, cycles);
    wait_cycles(3000);
    expect_read(RegAcqCount, '1, 32'(count), RespOkay, {what, ", ACQ_COUNT"});
    check_result_view(want);
  endtask

  // The bench holds a valid for one edge and asserts the core reset half a cycle later, then
  // drops its valids as a master must when it sees the reset.
  task automatic reset_in_access(bit write, string what);
    step_name = what;
    @(negedge clk_core);
    if (write) begin
      axil.awaddr = RegIrqEnable;
      axil.awvalid = 1'b1;
      axil.wdata = 32'h7FF;
      axil.wstrb = 4'hF;
      axil.wvalid = 1'b1;
    end else begin
      axil.araddr = RegId;
      axil.arvalid = 1'b1;
    end
    axil.bready = 1'b1;
    axil.rready = 1'b1;
    @(negedge clk_core);
    rst_core_n = 1'b0;
    host.idle();
    axil.bready = 1'b1;
    axil.rready = 1'b1;
    for (int k = 0; k < 100; k++) begin
      @(negedge clk_core);
      if (k == 60) rst_core_n = 1'b1;
      if (axil.bvalid === 1'b1 || axil.rvalid === 1'b1) begin
        note_error($sformatf("%s: a response %0d cycles after the reset", what, k));
        break;
      end
    end
    host.idle();
    expect_read(RegId, '1, IdValue, RespOkay, {what, ", ID after"});
    expect_read(RegIrqEnable, '1, 32'd0, RespOkay, {what, ", IRQ_ENABLE after"});
  endtask

  task automatic test_host_errors();
    hwk_env_sat      sat;
    longint unsigned block;
    longint unsigned start;
    longint          round;
    acq_result_t     result;
    acq_record_t     want[3];
    int              acq_bursts[$];
    logic [15:0]     addresses[$];

    needs_dumps = 1'b0;
    sat = new();
    sat.prn = 5;
    sat.doppler_hz = 0.0;
    sat.code_phase_chips = 300.0;
    sat.cn0_dbhz = 45.0;
    gen.add(sat);
    snap_model = new();
    acq_model = new();
    u_rf.set_ratio(4.0);
    u_mem.inject_error(0, RespSlverr);
    reset_all();
    align_pairs();

    // the capture runs while the registers are tried
    expect_write(RegSnapL1IfRate, if_rate_l1(), RespOkay, "SNAP_L1_IF_RATE");
    expect_write(RegSnapShift, 32'd8, RespOkay, "SNAP_SHIFT");
    host.read_sample_index(start);
    block = start / 256 + 16;
    start = 256 * block;
    snap_command(block, 1'b1, 1'b0, RespOkay, "capture L1");
    expect_write(RegIrqEnable, 32'h140, RespOkay, "enable ACQ_DROP and ACQ_DMA_ERR");

    // sample port
    expect_write(RegHistWindow, 32'd16, RespOkay, "HIST_WINDOW 16");
    expect_unchanged(RegHistWindow, 32'd15, 32'd16, "HIST_WINDOW 15");
    expect_write(RegHistWindow, 32'h0100_0000, RespOkay, "HIST_WINDOW 2^24");
    expect_unchanged(RegHistWindow, 32'h0100_0001, 32'h0100_0000, "HIST_WINDOW 2^24+1");
    expect_write(RegHistWindow, 32'd16368, RespOkay, "HIST_WINDOW back to 16368");
    addresses = '{16'h0410, 16'h0480, 16'h04FC};
    foreach (addresses[k]) begin
      expect_read(addresses[k], '1, 32'd0, RespSlverr, "sample port hole read");
      expect_write(addresses[k], 32'hFFFF_FFFF, RespSlverr, "sample port hole write");
    end

    // measurement unit
    expect_unchanged(RegEpochPeriod, 32'd163679, 32'd163680, "EPOCH_PERIOD 163679");
    expect_unchanged(RegEpochPeriod, 32'd16368001, 32'd163680, "EPOCH_PERIOD 16368001");
    expect_write(RegEpochPeriod, 32'd16368000, RespOkay, "EPOCH_PERIOD 1 Hz");
    expect_write(RegEpochPeriod, 32'd163680, RespOkay, "EPOCH_PERIOD 100 Hz");
    expect_unchanged(RegEpochCount, 32'd5, 32'd0, "EPOCH_COUNT write");
    expect_unchanged(RegViewSeq, 32'd5, 32'd0, "VIEW_SEQ write");
    expect_unchanged(RegRecordView + 16'h0040, 32'd5, 32'd0, "record view write");
    addresses = '{16'h0618, 16'h0680, 16'h06FC};
    foreach (addresses[k]) begin
      expect_read(addresses[k], '1, 32'd0, RespSlverr, "measurement hole read");
      expect_write(addresses[k], 32'hFFFF_FFFF, RespSlverr, "measurement hole write");
    end
    expect_read(RegEpochPeriod + 16'd2, 32'd0, 32'd0, RespSlverr, "unaligned EPOCH_PERIOD read");

    // epoch schedule refusals against the newest round
    wait_round(2);
    current_round(round);
    expect_write(RegEpochStartLo, 32'(256 * round), RespOkay, "EPOCH_START_LO begun");
    expect_write(RegEpochStartHi, 32'd0, RespOkay, "EPOCH_START_HI while disabled");
    expect_unchanged(RegEpochCtrl, 32'd1, 32'd0, "enable with a begun START");
    expect_write(RegEpochStartHi, 32'd1, RespOkay, "EPOCH_START_HI 1");
    expect_write(RegEpochCtrl, 32'd1, RespOkay, "enable with a future START");
    expect_write(RegEpochStartLo, 32'(256 * round), RespOkay, "EPOCH_START_LO begun again");
    expect_unchanged(RegEpochStartHi, 32'd0, 32'd1, "rebase onto a begun block");
    expect_read(RegEpochCtrl, '1, 32'd1, RespOkay, "EPOCH_CTRL after the refused rebase");
    expect_write(RegEpochCtrl, 32'd0, RespOkay, "disable epochs");

    // dma writer
    addresses = '{RegMeasWr, RegMeasDrops, RegAcqWr, RegAcqDrops};
    foreach (addresses[k]) expect_unchanged(addresses[k], 32'd3, 32'd0, "ring index write");
    expect_unchanged(RegMeasCtrl, 32'd1, 32'd0, "enable a measurement ring of size 0");
    expect_unchanged(RegAcqCtrl, 32'd1, 32'd0, "enable an acquisition ring of size 0");
    expect_write(RegMeasSize, 32'd8, RespOkay, "MEAS_SIZE 8");
    expect_write(RegMeasRd, 32'd6, RespOkay, "MEAS_RD 6");
    expect_write(RegMeasSize, 32'd4, RespOkay, "MEAS_SIZE 4");
    expect_unchanged(RegMeasCtrl, 32'd1, 32'd0, "enable with MEAS_RD past MEAS_SIZE");
    expect_write(RegAcqSize, 32'd8, RespOkay, "ACQ_SIZE 8");
    expect_write(RegAcqRd, 32'd7, RespOkay, "ACQ_RD 7");
    expect_write(RegAcqSize, 32'd2, RespOkay, "ACQ_SIZE 2");
    expect_unchanged(RegAcqCtrl, 32'd1, 32'd0, "enable with ACQ_RD past ACQ_SIZE");
    expect_write(RegAcqRd, 32'd0, RespOkay, "ACQ_RD 0");
    addresses = '{16'h071C, 16'h073C, 16'h0780, 16'h07FC};
    foreach (addresses[k]) begin
      expect_read(addresses[k], '1, 32'd0, RespSlverr, "dma hole read");
      expect_write(addresses[k], 32'hFFFF_FFFF, RespSlverr, "dma hole write");
    end
    expect_read(RegMeasSize + 16'd1, 32'd0, 32'd0, RespSlverr, "unaligned MEAS_SIZE read");
    expect_irq(32'h0, 1'b0, "no cause from the refusals");

    // a record dropped on the disabled ring
    wait_snap_valid(2_000_000);
    expect_read(RegSnapStatus, 32'h377, 32'h1, RespOkay, "SNAP_STATUS after the capture");
    model_snapshot(start, 8);
    acq_request(32'h10, 1, 1, 0, 1048576, 32'h07FF_07FF, 5);
    acq_model.search_prn(5, result);
    for (int k = 0; k < 3; k++) acq_model.pack(result, k + 1, start, want[k]);
    run_search(1, want[0], "search with the ring disabled");
    expect_acq_ring(32'd0, 32'd1, 32'd0, "after the drop");
    expect_irq(32'h240, 1'b1, "ACQ_DROP");
    expect_write(RegIrqStatus, 32'h240, RespOkay, "clear ACQ_DROP and ACQ_DONE");
    expect_irq(32'h0, 1'b0, "ACQ_DROP cleared");

    // the first acquisition burst is answered with SLVERR
    acq_ring_enable();
    run_search(2, want[1], "search into an erroring ring");
    expect_acq_ring(32'd0, 32'd2, 32'h2, "after the error");
    expect_irq(32'h340, 1'b1, "ACQ_DMA_ERR");
    expect_write(RegIrqStatus, 32'h340, RespOkay, "clear the acquisition causes");
    expect_irq(32'h0, 1'b0, "acquisition causes cleared");

    // clearing the stopped bit and the drops resumes at ACQ_WR
    expect_write(RegAcqCtrl, 32'h7, RespOkay, "clear stopped and drops");
    expect_acq_ring(32'd0, 32'd0, 32'd0, "after the clear");
    run_search(3, want[2], "search after the resume");
    expect_acq_ring(32'd1, 32'd0, 32'd0, "after the resume");
    expect_irq(32'h200, 1'b0, "ACQ_DONE alone");
    foreach (u_mem.completed[k]) if (u_mem.completed[k].id == 4'd1) acq_bursts.push_back(k);
    if (acq_bursts.size() != 2) begin
      note_error($sformatf("%0d acquisition bursts, expected 2", acq_bursts.size()));
    end else begin
      for (int k = 0; k < 2; k++) begin
        acq_record_t seen;
        for (int w = 0; w < 8; w++) seen[w] = u_mem.completed[acq_bursts[k]].data[w];
        if (u_mem.completed[acq_bursts[k]].addr != AcqRingBase || seen != want[k+1]) begin
          note_error($sformatf("acquisition burst %0d at %h:%s, expected at %h:%s", k,
                               u_mem.completed[acq_bursts[k]].addr, record_text(seen),
                               AcqRingBase, record_text(want[k+1])));
        end
      end
    end

    // core resets while a read and then a write is offered
    reset_in_access(1'b0, "core reset during a read");
    expect_write(RegIrqEnable, 32'h140, RespOkay, "IRQ_ENABLE before the second reset");
    reset_in_access(1'b1, "core reset during a write");
    expect_read(RegAcqCtrl, '1, 32'd0, RespOkay, "ACQ_CTRL after the resets");
    expect_read(RegAcqDrops, '1, 32'd0, RespOkay, "ACQ_DROPS after the resets");
    expect_read(RegAcqCount, '1, 32'd0, RespOkay, "ACQ_COUNT after the resets");
    expect_read(RegSnapStatus, '1, 32'd0, RespOkay, "SNAP_STATUS after the resets");
    expect_read(RegHistWindow, '1, 32'd16368, RespOkay, "HIST_WINDOW after the resets");
    expect_irq(32'h0, 1'b0, "IRQ_STATUS after the resets");
  endtask
