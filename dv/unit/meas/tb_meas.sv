module tb_meas;
  import hwk_pkg::*;
  import tb_meas_pkg::*;

  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam longint SetTimeout = 2000;
  localparam longint SetLatency = 44;
  localparam int unsigned TakeLatency = 1;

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

  logic                            epoch_next_valid;
  sample_index_t                   epoch_next;
  logic                            epoch_take = 1'b0;
  block_t                          round = '0;
  logic                            latch_valid = 1'b0;
  latch_t                          latch = '0;
  logic                            fields_valid = 1'b0;
  epoch_fields_t                   fields = '0;
  logic                            marker_valid = 1'b0;
  block_t                          marker_block = '0;
  chan_mode_e    [NumChannels-1:0] chan_mode = '{default: ModeOff};
  generation_t   [NumChannels-1:0] chan_gen = '0;
  channel_mask_t                   overrun = '0;
  logic                            sample_loss = 1'b0;
  logic                            rec_valid;
  record_t                         rec;
  logic                            irq_epoch;
  reg_req_t                        reg_req = '0;
  reg_rsp_t                        reg_rsp;

  hwk_meas_top u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .epoch_next_valid_o(epoch_next_valid),
      .epoch_next_o      (epoch_next),
      .epoch_take_i      (epoch_take),
      .round_i           (round),
      .latch_valid_i     (latch_valid),
      .latch_i           (latch),
      .fields_valid_i    (fields_valid),
      .fields_i          (fields),
      .marker_valid_i    (marker_valid),
      .marker_block_i    (marker_block),
      .chan_mode_i       (chan_mode),
      .chan_gen_i        (chan_gen),
      .overrun_i         (overrun),
      .sample_loss_i     (sample_loss),
      .rec_valid_o       (rec_valid),
      .rec_o             (rec),
      .irq_epoch_o       (irq_epoch),
      .reg_req_i         (reg_req),
      .reg_rsp_o         (reg_rsp)
  );

  function automatic void fail(string text);
    $display("TEST FAILED %s (cycle %0d)", text, cycle);
    $fatal(1);
  endfunction

  tb_rng         rng;
  schedule_model sched;
  epoch_set      pending_q           [$];
  epoch_set      history             [int unsigned];
  record_t       got_q               [$];
  int unsigned   sets_done = 0;
  int unsigned   set_number = 0;
  bit            set_busy = 0;
  bit            pause_req = 0;
  bit            paused = 0;
  longint        marker_cycle = 0;
  int unsigned   stale_pct = 5;
  int unsigned   snap_pct = 0;
  int unsigned   n_snap_latches = 0;
  int unsigned   n_late_changes = 0;
  int unsigned   install_pct = 3;
  int unsigned   round_gap_max = 4;
  int unsigned   late_change_pct = 0;

  // register access over the local bus
  semaphore      reg_lock = new(1);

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
      if (wait_cycles > 200) fail($sformatf("no register response at %h", addr));
    end
    error = reg_rsp.error;
    rdata = reg_rsp.rdata;
    reg_lock.put(1);
  endtask

  task automatic check_read(logic [15:0] addr, logic [31:0] expected);
    logic error;
    logic [31:0] value;
    reg_access(1'b0, addr, '0, error, value);
    if (error) fail($sformatf("read %h answered SLVERR", addr));
    if (value !== expected) fail($sformatf("read %h = %h, expected %h", addr, value, expected));
  endtask

  task automatic expect_error(bit write, logic [15:0] addr, logic [31:0] wdata);
    logic error;
    logic [31:0] value;
    reg_access(write, addr, wdata, error, value);
    if (!error) fail($sformatf("%s %h accepted", write ? "write" : "read", addr));
    if (!write && value != 0) fail($sformatf("refused read %h returned %h", addr, value));
  endtask

  // schedule writes are made between rounds so that the refusal rule has one answer
  task automatic sched_write(logic [15:0] addr, logic [31:0] value);
    logic error;
    logic [31:0] rdata;
    bit refused;
    pause_req = 1;
    while (!paused) @(posedge clk);
    refused = sched.write(addr, value, round);
    reg_access(1'b1, addr, value, error, rdata);
    if (error != refused) begin
      fail($sformatf(
           "write %h = %h answered error=%0d, expected %0d (round %0d)",
           addr,
           value,
           error,
           refused,
           round
           ));
    end
    pause_req = 0;
  endtask

  // record view, read between two reads of the sequence number
  task automatic check_view(int unsigned words);
    logic [31:0] seq_before;
    logic [31:0] seq_after;
    logic [31:0] value[$];
    int unsigned chan[$];
    int unsigned word[$];
    logic error;
    logic [31:0] data;
    reg_access(1'b0, ViewSeqReg, '0, error, seq_before);
    for (int n = 0; n < words; n++) begin
      chan.push_back(rng.below(NumChannels));
      word.push_back(rng.below(16));
      reg_access(1'b0, ViewReg + 16'(64 * chan[n] + 4 * word[n]), '0, error, data);
      if (error) fail("view read refused");
      value.push_back(data);
    end
    reg_access(1'b0, ViewSeqReg, '0, error, seq_after);
    if (seq_before != seq_after) return;
    for (int n = 0; n < words; n++) begin
      logic [31:0] expected;
      record_t full;
      expected = 0;
      if (seq_before != 0) begin
        if (!history.exists(seq_before))
          fail($sformatf("view shows set %0d that never completed", seq_before));
        full = history[seq_before].record(chan[n]);
        expected = full[32*word[n]+:32];
      end
      if (value[n] !== expected) begin
        fail($sformatf(
             "view set %0d channel %0d word %0d = %h, expected %h",
             seq_before,
             chan[n],
             word[n],
             value[n],
             expected
             ));
      end
    end
  endtask

  // back end: fields in channel order, then the marker
  task automatic send_fields(epoch_set set, block_t block, bit visited[NumChannels]);
    repeat (rng.range(2, 60)) @(posedge clk);
    for (int c = 0; c < NumChannels; c++) begin
      chan_epoch e;
      e = set.chan[c];
      if (visited[c]) begin
        @(posedge clk);
        fields_valid <= 1'b1;
        fields.chan <= 6'(c);
        fields.gen <= e.field_ok ? e.gen : e.gen + 8'(rng.range(1, 255));
        fields.mode <= e.mode;
        fields.prompt <= e.prompt;
        fields.lock <= e.lock;
        fields.cn0 <= e.cn0;
        @(posedge clk);
        fields_valid <= 1'b0;
        repeat (rng.below(6)) @(posedge clk);
      end
    end
    repeat (rng.below(20)) @(posedge clk);
    pending_q.push_back(set);
    marker_cycle = cycle + 1;
    marker_valid <= 1'b1;
    marker_block <= block;
    @(posedge clk);
    marker_valid <= 1'b0;
  endtask

  task automatic send_latch(int c, chan_epoch e, sample_index_t sample);
    int unsigned gap;
    gap = rng.below(4);
    if (gap > 0) begin
      latch_valid <= 1'b0;
      repeat (gap) @(posedge clk);
    end
    if (rng.chance(3)) begin
      latch_valid  <= 1'b1;
      latch.kind   <= LatchSnapshot;
      latch.chan   <= 6'(c);
      latch.sample <= sample + 64'(rng.range(1, 1000));
      @(posedge clk);
    end
    latch_valid <= 1'b1;
    latch.kind <= LatchEpoch;
    latch.chan <= 6'(c);
    latch.gen <= e.latch_ok ? e.gen : e.gen - 8'(rng.range(1, 255));
    latch.sample <= sample;
    latch.nco <= e.nco;
    latch.rates <= e.rates;
    @(posedge clk);
    // a snapshot start on the epoch sample follows the epoch latch on the next beat, with the
    // same channel, generation and sample, so only its kind keeps it out of the record
    if (snap_pct != 0 && c < NumL1Channels && rng.chance(snap_pct)) begin
      logic [191:0] bits;
      bits = {rng.next64(), rng.next64(), rng.next64()};
      latch.kind  <= LatchSnapshot;
      latch.gen   <= e.gen;
      latch.nco   <= bits[$bits(nco_state_t)-1:0];
      latch.rates <= ~e.rates;
      n_snap_latches++;
      @(posedge clk);
    end
  endtask

  // correlator: a latch for every channel visited in the epoch round
  task automatic epoch_round(block_t block, sample_index_t sample);
    epoch_set set;
    bit visited[NumChannels];
    set = new();
    set.sample = sample;
    set.number = ++set_number;
    set.sample_loss = sample_loss;
    set.overrun = overrun;
    for (int c = 0; c < NumChannels; c++) begin
      chan_epoch e;
      logic [191:0] bits;
      e = set.chan[c];
      e.mode = chan_mode[c];
      e.gen = chan_gen[c];
      visited[c] = (chan_mode[c] != ModeOff) && !overrun[c];
      e.latch_ok = visited[c] && !rng.chance(stale_pct);
      e.field_ok = visited[c] && !rng.chance(stale_pct);
      bits = {rng.next64(), rng.next64(), rng.next64()};
      e.nco = bits[$bits(nco_state_t)-1:0];
      bits = {rng.next64(), rng.next64(), rng.next64()};
      e.rates = bits[$bits(nco_rates_t)-1:0];
      e.prompt = rng.next64();
      e.lock = 6'(rng.below(64));
      e.cn0 = 16'(rng.next32());
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (visited[c]) begin
        send_latch(c, set.chan[c], sample);
      end
    end
    latch_valid <= 1'b0;
    fork
      send_fields(set, block, visited);
    join_none
  endtask

  // channel installs and halts between sets
  function automatic void install_random();
    int unsigned c;
    c = rng.below(NumChannels);
    case (rng.below(
        8
    ))
      0: overrun[c] = (chan_mode[c] != ModeOff);
      1: sample_loss = !sample_loss;
      default: begin
        if (c < NumL1Channels) chan_mode[c] = rng.chance(70) ? ModeCa : ModeOff;
        else chan_mode[c] = rng.chance(20) ? ModeOff : chan_mode_e'(rng.range(2, 5));
        chan_gen[c] = chan_gen[c] + 1'b1;
        overrun[c]  = 1'b0;
      end
    endcase
  endfunction

  // Every channel changes mode and generation in the cycle after the take and
  // changes back, which the set must not see. The changes are made half a
  // cycle after the edges, so they do not race the unit's registers.
  task automatic late_channel_change();
    chan_mode_e  [NumChannels-1:0] mode_before;
    generation_t [NumChannels-1:0] gen_before;
    mode_before = chan_mode;
    gen_before  = chan_gen;
    #0.5;
    for (int c = 0; c < NumChannels; c++) begin
      chan_mode[c] = (chan_mode[c] == ModeOff) ? ModeCa : ModeOff;
      chan_gen[c]  = chan_gen[c] + 1'b1;
    end
    n_late_changes++;
    repeat (TakeLatency) @(posedge clk);
    #0.5;
    chan_mode = mode_before;
    chan_gen  = gen_before;
  endtask

  // scheduler: one round per few cycles, the epoch taken at the start of its round
  bit     skip_next_take = 0;
  longint miss_grace = 0;

  task automatic next_round();
    if (epoch_next_valid && block_of(epoch_next) <= round && longint'(cycle) >= miss_grace) begin
      fail($sformatf(
           "epoch %0d of block %0d missed, round %0d", epoch_next, block_of(epoch_next), round));
    end
    round <= round + 1'b1;
    if (epoch_next_valid && block_of(epoch_next) == round + 1'b1 && skip_next_take) begin
      // a scheduler that misses the epoch, which the unit must drop
      skip_next_take = 0;
      sched.take();
      miss_grace = longint'(cycle) + 16;
    end else if (epoch_next_valid && block_of(epoch_next) == round + 1'b1) begin
      sample_index_t taken;
      block_t block;
      taken = epoch_next;
      block = round + 1'b1;
      if (!sched.next_valid || sched.next != epoch_next) begin
        fail($sformatf(
             "epoch at %0d, expected %0d (valid %0d)", epoch_next, sched.next, sched.next_valid));
      end
      sched.take();
      set_busy = 1;
      epoch_take <= 1'b1;
      @(posedge clk);
      epoch_take <= 1'b0;
      // the unit registers the take, so latches and the next round come one cycle later
      if (late_change_pct != 0 && rng.chance(late_change_pct)) late_channel_change();
      else repeat (TakeLatency) @(posedge clk);
      epoch_round(block, taken);
    end else if (sched.next_valid && block_of(sched.next) == round + 1'b1) begin
      fail($sformatf("no epoch offered for block %0d", round + 1'b1));
    end
  endtask

  task automatic round_engine();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        round <= '0;
        epoch_take <= 1'b0;
      end else if (pause_req) begin
        paused = 1;
      end else begin
        paused = 0;
        repeat (rng.below(round_gap_max)) @(posedge clk);
        if (!set_busy && rng.chance(install_pct)) install_random();
        if (!pause_req && rst_n) next_round();
      end
    end
  endtask

  // record checker
  always @(posedge clk) begin
    if (!rst_n) begin
      got_q.delete();
    end else begin
      if (rec_valid) got_q.push_back(rec);
      if (irq_epoch) begin
        epoch_set set;
        int unsigned n;
        if (pending_q.size() == 0) fail("set completed without a marker");
        set = pending_q.pop_front();
        n   = 0;
        for (int c = 0; c < NumChannels; c++) begin
          if (!set.has_record(c)) continue;
          if (n >= got_q.size())
            fail($sformatf("set %0d: no record for channel %0d", set.number, c));
          if (got_q[n] !== set.record(c)) begin
            $display("got      %h", got_q[n]);
            $display("expected %h", set.record(c));
            fail($sformatf("set %0d: record of channel %0d differs", set.number, c));
          end
          n++;
        end
        if (n != got_q.size())
          fail($sformatf("set %0d: %0d records, expected %0d", set.number, got_q.size(), n));
        got_q.delete();
        if (longint'(cycle) - marker_cycle != SetLatency) begin
          fail($sformatf(
               "set %0d completed %0d cycles after its marker",
               set.number,
               longint'(cycle) - marker_cycle
               ));
        end
        history[set.number] = set;
        sets_done++;
        set_busy = 0;
      end
      if (pending_q.size() > 0 && longint'(cycle) - marker_cycle > SetTimeout)
        fail("set not completed after its marker");
    end
  end

  task automatic wait_sets(int unsigned count);
    int unsigned target;
    target = sets_done + count;
    while (sets_done < target) @(posedge clk);
  endtask

  task automatic enable_epochs(int unsigned period, int unsigned lead_blocks);
    longint unsigned start;
    sched_write(EpochPeriodReg, period);
    start = (longint'(round) + lead_blocks) * 256 + rng.below(256);
    sched_write(EpochStartLoReg, start[31:0]);
    sched_write(EpochStartHiReg, start[63:32]);
    sched_write(EpochCtrlReg, 32'h1);
  endtask

  task automatic check_registers();
    check_read(EpochPeriodReg, sched.read(EpochPeriodReg));
    check_read(EpochStartLoReg, sched.read(EpochStartLoReg));
    check_read(EpochStartHiReg, sched.read(EpochStartHiReg));
    check_read(EpochCtrlReg, sched.read(EpochCtrlReg));
    check_read(EpochCountReg, sets_done);
    check_read(ViewSeqReg, sets_done);
  endtask

  // directed schedule cases
  task automatic test_schedule();
    longint unsigned start;
    int unsigned sets_before;
    check_registers();
    check_view(8);
    expect_error(1'b0, 16'h0618, '0);
    expect_error(1'b0, 16'h2A00, '0);
    expect_error(1'b1, EpochCountReg, 32'h5);
    expect_error(1'b1, ViewSeqReg, 32'h5);
    expect_error(1'b1, ViewReg, 32'h5);
    expect_error(1'b0, 16'h0602, '0);
    sched_write(EpochPeriodReg, PeriodMin - 1);
    sched_write(EpochPeriodReg, PeriodMax + 1);
    sched_write(EpochPeriodReg, PeriodMax);
    sched_write(EpochPeriodReg, PeriodMin);
    check_registers();

    // a start in a block already begun
    repeat (200) @(posedge clk);
    start = longint'(round) * 256 + 255;
    sched_write(EpochStartLoReg, start[31:0]);
    sched_write(EpochStartHiReg, start[63:32]);
    sched_write(EpochCtrlReg, 32'h1);
    check_registers();

    // the earliest start that is still allowed
    start = (longint'(round) + 1) * 256;
    sched_write(EpochStartLoReg, start[31:0]);
    sched_write(EpochStartHiReg, start[63:32]);
    sched_write(EpochCtrlReg, 32'h1);
    wait_sets(1);
    check_registers();

    // period change takes effect after the next epoch
    sched_write(EpochPeriodReg, PeriodMin + 12345);
    wait_sets(2);
    check_registers();

    // a missed epoch is dropped and the next one keeps the period
    skip_next_take = 1;
    wait_sets(1);
    if (skip_next_take) fail("epoch to miss never came");
    check_registers();

    // rebase while enabled, refused and accepted
    start = longint'(round) * 256;
    sched_write(EpochStartHiReg, start[63:32]);
    start = (longint'(round) + 100) * 256 + 17;
    sched_write(EpochStartLoReg, start[31:0]);
    sched_write(EpochStartHiReg, start[63:32]);
    wait_sets(1);
    check_view(16);

    // a start far ahead, then back to a block already begun
    sched_write(EpochStartHiReg, 32'h1);
    check_registers();
    sched_write(EpochStartHiReg, 32'h0);

    // disabling drops the pending epoch
    sets_before = sets_done;
    sched_write(EpochCtrlReg, 32'h0);
    repeat (8000) @(posedge clk);
    if (sets_done != sets_before) fail("epoch after disable");
    check_registers();
    enable_epochs(PeriodMin, 2);
    wait_sets(2);
    check_registers();
    check_view(32);
  endtask

  // view reads at any time, also while a set is written
  bit reader_stop = 0;

  task automatic view_reader();
    while (!reader_stop) begin
      repeat (rng.below(200)) @(posedge clk);
      check_view(rng.range(1, 4));
    end
  endtask

  // random sets with schedule changes
  task automatic test_sets(int unsigned count);
    reader_stop = 0;
    fork
      view_reader();
    join_none
    enable_epochs(rng.range(PeriodMin, 2 * PeriodMin), rng.range(1, 50));
    for (int unsigned n = 0; n < count; n++) begin
      case (rng.below(
          10
      ))
        0: sched_write(EpochPeriodReg, rng.range(PeriodMin, PeriodMin + 50000));
        1: begin
          longint unsigned start;
          start = (longint'(round) + rng.range(1, 300)) * 256 + rng.below(256);
          sched_write(EpochStartLoReg, start[31:0]);
          sched_write(EpochStartHiReg, start[63:32]);
        end
        default: ;
      endcase
      wait_sets(1);
      check_view(rng.range(2, 12));
      if (rng.chance(20)) check_registers();
    end
    reader_stop = 1;
  endtask

  // core reset while records leave
  task automatic test_reset();
    logic error;
    logic [31:0] value;
    test_sets(3);
    while (!rec_valid) @(posedge clk);
    repeat (rng.below(20)) @(posedge clk);
    #0.5 rst_n = 1'b0;
    pending_q.delete();
    history.delete();
    sets_done = 0;
    set_number = 0;
    set_busy = 0;
    sched = new();
    fields_valid <= 1'b0;
    marker_valid <= 1'b0;
    latch_valid <= 1'b0;
    reg_req <= '0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // the logic leaves reset one cycle after the port, and its first cycle takes an access
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: EpochPeriodReg, wdata: '0, wstrb: 4'hF};
    @(posedge clk);
    reg_req <= '0;
    while (!reg_rsp.ready) @(posedge clk);
    if (reg_rsp.error || reg_rsp.rdata != PeriodMin) fail("first access after reset");
    if (rec_valid || epoch_next_valid) fail("activity after reset");
    check_registers();
    check_view(16);
    reg_access(1'b0, ViewReg, '0, error, value);
    if (error || value != 0) fail("view after reset");
    test_sets(4);
  endtask

  initial begin
    int unsigned seed;
    string test;
    int unsigned count;

    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "sets";
    if (!$value$plusargs("count=%d", count)) count = 12;
    void'($value$plusargs("stale_pct=%d", stale_pct));
    void'($value$plusargs("snap_pct=%d", snap_pct));
    void'($value$plusargs("install_pct=%d", install_pct));
    void'($value$plusargs("late_change_pct=%d", late_change_pct));
    rng   = new(seed);
    sched = new();
    for (int c = 0; c < NumChannels; c++) begin
      if (c < NumL1Channels) chan_mode[c] = rng.chance(80) ? ModeCa : ModeOff;
      else chan_mode[c] = rng.chance(30) ? ModeOff : chan_mode_e'(rng.range(2, 5));
      chan_gen[c] = 8'(rng.below(256));
    end
    $display("tb_meas test %s seed %0d", test, seed);

    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    fork
      round_engine();
    join_none
    repeat (2) @(posedge clk);

    case (test)
      "schedule": test_schedule();
      "sets": test_sets(count);
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (snap_pct != 0 && n_snap_latches == 0) fail("no snapshot latch sent");
    if (late_change_pct != 0 && n_late_changes == 0) fail("no channel change after a take");
    $display("TEST PASSED tb_meas %s seed %0d, %0d sets, %0d snapshot latches", test, seed,
             sets_done, n_snap_latches);
    $finish;
  end

endmodule
