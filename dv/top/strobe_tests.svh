  // writes with partial and zero byte strobes
  /* verilator lint_off IMPURE */
  localparam logic [3:0] PartialStrobes[8] = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'h6, 4'hE};

  task automatic expect_write_strobe(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                     logic [1:0] want_resp, string what);
    /*verilator no_inline_task*/
    logic [1:0] resp;
    step_name = what;
    host.write(addr, data, resp, strb);
    if (resp != want_resp) begin
      note_error($sformatf("%s: write %h to %h with strobe %b answered %0d, expected %0d", what,
                           data, addr, strb, resp, want_resp));
    end
  endtask

  // every partial or zero strobe is refused and the register keeps want
  task automatic expect_strobes_refused(logic [15:0] addr, logic [31:0] data, logic [31:0] want,
                                        string what);
    /*verilator no_inline_task*/
    foreach (PartialStrobes[k]) begin
      expect_write_strobe(addr, data, PartialStrobes[k], RespSlverr, what);
      expect_read(addr, '1, want, RespOkay, $sformatf("%s, value after strobe %b", what,
                                                      PartialStrobes[k]));
    end
  endtask

  // an address with no register refuses the write whatever the strobe and still reads zero
  task automatic expect_strobes_unmapped(logic [15:0] addr);
    /*verilator no_inline_task*/
    foreach (PartialStrobes[k]) begin
      expect_write_strobe(addr, 32'hFFFF_FFFF, PartialStrobes[k], RespSlverr, "unmapped write");
    end
    expect_read(addr, '1, 32'd0, RespSlverr, "unmapped read after partial writes");
  endtask

  // A partial strobe on a register that the design may set meanwhile is refused, and no bit that
  // the write would clear is cleared.
  task automatic expect_strobe_keeps_set(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                                         string what);
    /*verilator no_inline_task*/
    logic [31:0] previous;
    logic [31:0] current;
    logic [1:0]  rresp;
    host.read(addr, previous, rresp);
    expect_write_strobe(addr, data, strb, RespSlverr, what);
    host.read(addr, current, rresp);
    if (rresp != RespOkay || (current & previous & data) != (previous & data)) begin
      note_error($sformatf("%s: %h held %h, write %h strobe %b, then reads %h answered %0d", what,
                           addr, previous, data, strb, current, rresp));
    end
  endtask

  task automatic test_strobes();
    hwk_env_chan_cfg cfg;
    hwk_env_chan_cfg spare;
    longint          round;
    longint          start;
    longint          epoch;
    int unsigned     staged_errors;
    logic [31:0]     status;
    logic [31:0]     view;
    logic [31:0]     value;
    logic [15:0]     unmapped[$];

    u_rf.set_ratio(4.0);
    reset_all();

    // scheduler: staging, polynomial, jump row
    expect_write(RegStgCarrRate, 32'h1234_5678, RespOkay, "STG_CARR_RATE");
    expect_strobes_refused(RegStgCarrRate, 32'hA5A5_A5A5, 32'h1234_5678, "STG_CARR_RATE partial");
    expect_write(RegStgCarrRate, 32'hA5A5_A5A5, RespOkay, "STG_CARR_RATE whole");
    expect_read(RegStgCarrRate, '1, 32'hA5A5_A5A5, RespOkay, "STG_CARR_RATE after the whole write");
    expect_strobes_refused(RegLfsrPoly, 32'h0123_4567, 32'(LfsrPolyReset), "LFSR_POLY partial");
    expect_write(RegJumpRow + 16'd20, 32'h0765_4321, RespOkay, "JUMP_ROW[5]");
    expect_strobes_refused(RegJumpRow + 16'd20, 32'h0012_3456, 32'h0765_4321,
                           "JUMP_ROW[5] partial");
    expect_write(RegJumpRow + 16'd20, 32'd0, RespOkay, "JUMP_ROW[5] back to zero");

    // measurement unit, with the enable in the byte that strobe 0001 carries
    expect_strobes_refused(RegEpochPeriod, 32'h0003_0000, 32'd163680, "EPOCH_PERIOD partial");
    expect_strobes_refused(RegEpochCtrl, 32'd1, 32'd0, "EPOCH_CTRL partial");

    // dma writer
    expect_write(RegMeasBaseLo, 32'h3456_7000, RespOkay, "MEAS_BASE_LO");
    expect_strobes_refused(RegMeasBaseLo, 32'h0000_0040, 32'h3456_7000, "MEAS_BASE_LO partial");
    expect_strobes_refused(RegMeasSize, 32'h0000_0808, 32'd0, "MEAS_SIZE partial");

    // back end, whose coefficient bits 31:21 read as zero
    expect_write(RegCoefC1 + 16'h0040, 32'hFFE1_2345, RespOkay, "COEF_C1[2]");
    expect_read(RegCoefC1 + 16'h0040, '1, 32'h0001_2345, RespOkay, "COEF_C1[2] readback");
    expect_strobes_refused(RegCoefC1 + 16'h0040, 32'h0015_5555, 32'h0001_2345,
                           "COEF_C1[2] partial");
    expect_write(RegCoefC1 + 16'h0040, 32'd0, RespOkay, "COEF_C1[2] back to zero");
    expect_write(RegL2IfRate, 32'h8765_4321, RespOkay, "L2_IF_RATE");
    expect_strobes_refused(RegL2IfRate, 32'h0101_0101, 32'h8765_4321, "L2_IF_RATE partial");
    expect_write(RegL2IfRate, 32'd0, RespOkay, "L2_IF_RATE back to zero");

    // lock unit
    expect_strobes_refused(RegLockSlipThr, 32'h0000_1234, 32'h2000, "LOCK_SLIP_THR partial");
    expect_strobes_refused(RegLockPllCount, 32'h0000_0505, 32'h0A32, "LOCK_PLL_COUNT partial");
    expect_strobes_refused(RegHoStatus, 32'h0000_0001, 32'd0, "HO_STATUS[20] partial");

    // addresses with no register
    unmapped = '{16'h0004, 16'h0144, 16'h081C, 16'h0A30, 16'h0AFC, 16'h10FC, 16'h2A00, 16'hFFFC};
    foreach (unmapped[k]) expect_strobes_unmapped(unmapped[k]);

    // a partial commit installs nothing
    current_round(round);
    spare = new_ca(3, round + 400, 0.0, 100.5);
    host.stage(spare, staged_errors);
    if (staged_errors != 0) note_error("staging for the partial commit refused");
    foreach (PartialStrobes[k]) begin
      expect_write_strobe(RegStgCommit, 32'd3, PartialStrobes[k], RespSlverr, "STG_COMMIT partial");
    end
    expect_read(RegChanStatus + 16'd12, '1, 32'd0, RespOkay, "CHAN_STATUS[3] after partial commits");
    expect_read(RegIrqStatus, 32'(1) << IrqCommitRefused, 32'd0, RespOkay,
                "COMMIT_REFUSED after partial commits");
    expect_write(RegIrqStatus, 32'h7FF, RespOkay, "clear the causes");

    // one channel with a dump and one epoch give a record dropped on the disabled ring
    current_round(round);
    start = round + 6;
    cfg = new_ca(0, start, 1200.0, 955.5);
    start_channel(cfg);
    epoch = 256 * (start + 3) + 17;
    enable_epochs(epoch, 163680);
    checking = 1'b1;
    align();
    wait_round((epoch >> 8) + 3);
    wait_cycles(3000);
    expect_read(RegMeasDrops, '1, 32'd1, RespOkay, "MEAS_DROPS after the epoch");
    expect_read(RegEpochCount, '1, 32'd1, RespOkay, "EPOCH_COUNT after the epoch");
    expect_read(RegIrqStatus, 32'h30, 32'h30, RespOkay, "EPOCH and MEAS_DROP raised");

    // write-one-to-clear bits of MEAS_CTRL, and read-only registers
    expect_strobes_refused(RegMeasCtrl, 32'h0000_0004, 32'd0, "MEAS_CTRL partial clear");
    expect_read(RegMeasDrops, '1, 32'd1, RespOkay, "MEAS_DROPS after partial clears");
    expect_strobes_refused(RegMeasDrops, 32'd0, 32'd1, "MEAS_DROPS partial");
    expect_strobes_refused(RegEpochCount, 32'd0, 32'd1, "EPOCH_COUNT partial");
    host.read_value(RegRecordView + 16'h0004, view);
    expect_strobes_refused(RegRecordView + 16'h0004, ~view, view, "record view partial");
    expect_write(RegMeasCtrl, 32'h0000_0004, RespOkay, "MEAS_CTRL clear drops");
    expect_read(RegMeasDrops, '1, 32'd0, RespOkay, "MEAS_DROPS after the whole clear");

    // CHAN_STATUS ignores a whole write and refuses a partial one
    host.chan_status(0, status);
    if (status[2:0] != 3'(ModeCa) || status[4:3] != 2'b00) begin
      note_error($sformatf("CHAN_STATUS[0] %h with the channel running", status));
    end
    expect_write(RegChanStatus, 32'hFFFF_FFFF, RespOkay, "CHAN_STATUS whole write");
    expect_read(RegChanStatus, '1, status, RespOkay, "CHAN_STATUS after the whole write");
    expect_strobes_refused(RegChanStatus, 32'h0000_0000, status, "CHAN_STATUS partial");
    expect_strobes_refused(RegOverrunLo, 32'hFFFF_FFFF, 32'd0, "OVERRUN_LO partial");

    // local registers, sample port, snapshot and acquisition
    expect_write(RegIrqEnable, 32'h0000_0700, RespOkay, "IRQ_ENABLE");
    expect_strobes_refused(RegIrqEnable, 32'h0000_00FF, 32'h0000_0700, "IRQ_ENABLE partial");
    expect_write(RegIrqEnable, 32'd0, RespOkay, "IRQ_ENABLE back to zero");
    foreach (PartialStrobes[k]) begin
      expect_strobe_keeps_set(RegIrqStatus, 32'h0000_0030, PartialStrobes[k], "IRQ_STATUS partial");
      expect_strobe_keeps_set(RegSpStatus, 32'h0000_0003, PartialStrobes[k], "SP_STATUS partial");
      expect_strobe_keeps_set(RegSnapStatus, 32'h0000_0100, PartialStrobes[k],
                              "SNAP_STATUS partial");
    end
    expect_read(RegIrqStatus, 32'h30, 32'h30, RespOkay, "EPOCH and MEAS_DROP after partial clears");
    host.read_value(RegHistWindow, value);
    expect_strobes_refused(RegHistWindow, 32'h0000_1000, value, "HIST_WINDOW partial");
    expect_write(RegSnapStartHi, 32'd0, RespSlverr, "SNAP_START_HI with no band");
    host.read_value(RegSnapShift, value);
    expect_strobes_refused(RegSnapShift, 32'h0000_0505, value, "SNAP_SHIFT partial");
    host.read_value(RegAcqBins, value);
    expect_strobes_refused(RegAcqBins, 32'h0000_0005, value, "ACQ_BINS partial");

    expect_write(RegEpochCtrl, 32'd0, RespOkay, "disable epochs");
    current_round(round);
    settle(round - 1);
    expect_dumps_compared(0);
  endtask
