  // register block
  task automatic test_regs();
    logic [31:0] data;
    logic [1:0]  wresp;
    logic [1:0]  rresp;
    logic [15:0] unmapped[$];
    longint      round;
    hwk_env_chan_cfg cfg;

    needs_dumps = 1'b0;
    u_rf.set_ratio(4.0);
    reset_all();

    // reset values
    expect_read(RegId, '1, IdValue, RespOkay, "ID");
    expect_read(RegIrqStatus, '1, 32'd0, RespOkay, "IRQ_STATUS reset");
    expect_read(RegIrqEnable, '1, 32'd0, RespOkay, "IRQ_ENABLE reset");
    expect_read(RegLfsrPoly, '1, 32'(LfsrPolyReset), RespOkay, "LFSR_POLY reset");
    expect_read(RegStgMode, '1, 32'd0, RespOkay, "STG_MODE reset");
    expect_read(RegStgCodeRate, '1, 32'd0, RespOkay, "STG_CODE_RATE reset");
    expect_read(RegJumpRow + 16'd8, '1, 32'd0, RespOkay, "JUMP_ROW reset");
    expect_read(RegHistWindow, '1, 32'd16368, RespOkay, "HIST_WINDOW reset");
    expect_read(RegEpochPeriod, '1, 32'd163680, RespOkay, "EPOCH_PERIOD reset");
    expect_read(RegMeasCtrl, '1, 32'd0, RespOkay, "MEAS_CTRL reset");
    for (int chan = 0; chan < NumChannels; chan += 13) begin
      expect_read(RegChanStatus + 16'(4 * chan), 32'h1F, 32'd0, RespOkay, "CHAN_STATUS reset");
    end

    // unmapped addresses read zero and refuse writes
    unmapped = '{16'h0004, 16'h0018, 16'h0030, 16'h0138, 16'h0144, 16'h02A0, 16'h0FFC,
                 16'h10FC, 16'h1180, 16'h1FFC, 16'h2A00, 16'h3000, 16'hFFFC};
    foreach (unmapped[k]) begin
      expect_read(unmapped[k], '1, 32'd0, RespSlverr, "unmapped read");
      expect_write(unmapped[k], 32'hFFFF_FFFF, RespSlverr, "unmapped write");
      expect_read(unmapped[k], '1, 32'd0, RespSlverr, "unmapped read after write");
    end
    expect_read(RegId, '1, IdValue, RespOkay, "ID after unmapped writes");

    // staging values inside and outside their ranges
    expect_write(RegStgMode, 32'h2014_0501, RespOkay, "legal STG_MODE");
    expect_read(RegStgMode, '1, 32'h2014_0501, RespOkay, "STG_MODE readback");
    expect_write(RegStgMode, 32'h2014_0506, RespSlverr, "mode 6");
    expect_write(RegStgMode, 32'h2014_0001, RespSlverr, "PRN 0");
    expect_write(RegStgMode, 32'h2014_2601, RespSlverr, "PRN 38");
    expect_read(RegStgMode, '1, 32'h2014_0501, RespOkay, "STG_MODE after refusals");
    expect_write(RegStgSpacing, 32'h0800_0800, RespOkay, "spacing 2048");
    expect_write(RegStgSpacing, 32'h0400_0801, RespSlverr, "early spacing 2049");
    expect_write(RegStgSpacing, 32'h0801_0200, RespSlverr, "very early spacing 2049");
    expect_read(RegStgSpacing, '1, 32'h0800_0800, RespOkay, "STG_SPACING after refusals");
    expect_write(RegStgCodeChip, 32'h004A_4FEB, RespOkay, "chip 20459 period 74");
    expect_write(RegStgCodeChip, 32'h0000_4FEC, RespSlverr, "chip 20460");
    expect_write(RegStgCodeChip, 32'h004B_0000, RespSlverr, "period 75");
    expect_read(RegStgCodeChip, '1, 32'h004A_4FEB, RespOkay, "STG_CODE_CHIP after refusals");
    expect_write(RegStgStartHi, 32'h00FF_FFFF, RespOkay, "start high 2^24-1");
    expect_write(RegStgStartHi, 32'h0100_0000, RespSlverr, "start high 2^24");
    expect_read(RegStgStartHi, '1, 32'h00FF_FFFF, RespOkay, "STG_START_HI after refusal");
    expect_write(RegStgStartHi, 32'h0, RespOkay, "start high 0");

    // a write and a read on the same edge, the write served first
    for (int k = 0; k < 4; k++) begin
      logic [31:0] value;
      value = rng.next32() & 32'h07FF;
      host.write_read_same_cycle(RegIrqEnable, value, RegIrqEnable, wresp, data, rresp);
      if (wresp != RespOkay || rresp != RespOkay || data != value) begin
        note_error($sformatf("same-cycle write %h and read of IRQ_ENABLE gave %h (%0d/%0d)",
                             value, data, wresp, rresp));
      end
    end
    expect_write(RegIrqEnable, 32'h0, RespOkay, "IRQ_ENABLE clear");

    // commits that must be refused
    wait_cycles(256 * 4 * 6);
    current_round(round);
    cfg = new_ca(0, round + 50, 0.0, 10.5);
    expect_write(RegStgMode, cfg.mode_word(), RespOkay, "stage C/A");
    expect_write(RegStgStartLo, 32'(round + 50), RespOkay, "stage start");
    expect_write(RegStgCommit, 32'd40, RespSlverr, "commit of channel 40");
    expect_read(RegIrqStatus, 32'h8, 32'h8, RespOkay, "COMMIT_REFUSED raised");
    if (irq !== 1'b0) note_error("irq_o high with no cause enabled");
    expect_write(RegIrqEnable, 32'h8, RespOkay, "enable COMMIT_REFUSED");
    wait_cycles(4);
    if (irq !== 1'b1) note_error("irq_o low with COMMIT_REFUSED set and enabled");
    expect_write(RegIrqStatus, 32'h0, RespOkay, "write zero to IRQ_STATUS");
    expect_read(RegIrqStatus, 32'h8, 32'h8, RespOkay, "zero write keeps the cause");
    expect_write(RegIrqStatus, 32'h8, RespOkay, "RW1C COMMIT_REFUSED");
    expect_read(RegIrqStatus, '1, 32'h0, RespOkay, "cause cleared");
    wait_cycles(4);
    if (irq !== 1'b0) note_error("irq_o high after the cause was cleared");

    expect_write(RegStgCommit, 32'd20, RespSlverr, "C/A commit on an L2 channel");
    expect_write(RegStgMode, cfg.mode_word() & ~32'h001F_0000 | 32'h0003_0000, RespOkay,
                 "stage integration length 3");
    expect_write(RegStgCommit, 32'd0, RespSlverr, "C/A commit with integration length 3");
    expect_write(RegStgMode, 32'h0001_0102, RespOkay, "stage CM");
    expect_write(RegStgCommit, 32'd5, RespSlverr, "CM commit on an L1 channel");
    expect_write(RegStgMode, 32'h0002_0102, RespOkay, "stage CM with length 2");
    expect_write(RegStgCommit, 32'd25, RespSlverr, "CM commit with integration length 2");
    expect_write(RegStgMode, cfg.mode_word(), RespOkay, "stage C/A again");
    current_round(round);
    expect_write(RegStgStartLo, 32'(round), RespOkay, "stage a started block");
    expect_write(RegStgCommit, 32'd1, RespSlverr, "commit for a started block");
    expect_read(RegIrqStatus, 32'h8, 32'h8, RespOkay, "COMMIT_REFUSED after refusals");
    for (int chan = 0; chan < 26; chan += 5) begin
      expect_read(RegChanStatus + 16'(4 * chan), 32'h1F, 32'd0, RespOkay,
                  "CHAN_STATUS after refused commits");
    end
    expect_write(RegIrqStatus, 32'hFFFF, RespOkay, "clear all causes");
    if (irq !== 1'b0) begin
      wait_cycles(4);
      if (irq !== 1'b0) note_error("irq_o high after all causes were cleared");
    end

    // time base counters
    begin
      longint unsigned first;
      longint unsigned second;
      host.read_sample_index(first);
      wait_cycles(2000);
      host.read_sample_index(second);
      if (second <= first || second - first > 2100 / 4 + 64) begin
        note_error($sformatf("sample index moved from %0d to %0d in 2000 cycles", first,
                             second));
      end
    end
  endtask

  // the design's dumps of one channel against the direct reading of the rules
  // Dumps from sample 256 last_block on are left out on both sides, because the bench stops
  // collecting the design's dumps a few rounds after last_block.
  task automatic cross_check(hwk_env_chan_cfg cfg, longint last_block);
    hwk_env_ca_ref ref_chan;
    acc_t          dump;
    dump_obs_t     seen[$];
    longint        window_end;
    int            agree;
    int            missing;
    longint        first_missing;
    ref_chan = new(cfg);
    window_end = 256 * last_block;
    foreach (entry_log[k]) begin
      if (entry_log[k].entry.chan == cfg.chan && entry_log[k].entry.kind == EntryDump
          && 256 * longint'(entry_log[k].entry.block) + longint'(entry_log[k].entry.offset)
          < window_end) begin
        seen.push_back(entry_log[k]);
      end
    end

    agree = 0;
    missing = 0;
    first_missing = -1;
    for (longint sample = 256 * cfg.start_block; sample < window_end; sample++) begin
      if (ref_chan.step(sample, history(BandL1, sample_offset + sample), dump)) begin
        dump_obs_t item;
        if (seen.size() == 0) begin
          if (missing == 0) first_missing = sample;
          missing++;
          continue;
        end
        item = seen.pop_front();
        if (256 * longint'(item.entry.block) + longint'(item.entry.offset) != sample
            || item.acc !== dump) begin
          note_error($sformatf("direct reference: dump at %0d%s, design %s%s", sample,
                               hwk_env_scoreboard::acc_text(dump),
                               hwk_env_scoreboard::entry_text(item.entry),
                               hwk_env_scoreboard::acc_text(item.acc)));
        end else begin
          agree++;
        end
      end
    end

    // leftovers on either side
    if (missing > 0) begin
      note_error($sformatf("direct reference: %0d dumps from sample %0d on have no design dump",
                           missing, first_missing));
    end
    if (seen.size() > 0) begin
      note_error($sformatf("direct reference: %0d design dumps after its last dump, first %s",
                           seen.size(), hwk_env_scoreboard::entry_text(seen[0].entry)));
    end
    if (agree == 0) note_error("direct reference agrees with no design dump");
    $display("direct reference agrees with %0d design dumps", agree);
  endtask

  // one open-loop C/A channel against the model
  task automatic test_ca_open();
    hwk_env_sat      sat;
    hwk_env_chan_cfg cfg;
    longint          round;
    longint          start;
    int              span;
    real             ratio;
    int unsigned     lengths[6] = '{1, 2, 4, 5, 10, 20};

    if (!$value$plusargs("ratio=%f", ratio)) ratio = 6.0;
    if (!$value$plusargs("blocks=%d", span)) span = 150;
    u_rf.set_ratio(ratio);
    sat = new();
    sat.prn = 1 + rng.below(32);
    sat.doppler_hz = real'(rng.range(-4000, 4000));
    sat.code_phase_chips = real'(rng.below(1023 * 64)) / 64.0;
    sat.cn0_dbhz = 50.0;
    sat.with_data = 1'b1;
    sat.nav_bits = new[64];
    foreach (sat.nav_bits[k]) sat.nav_bits[k] = rng.chance(50);
    gen.add(sat);
    reset_all();

    wait_cycles(int'(256 * 3 * ratio));
    current_round(round);
    start = round + 6;
    cfg = new_ca(rng.below(NumL1Channels), start, sat.doppler_hz, sat.code_phase_chips
                 + real'(256 * start) * 1.023 / 16.368 * (1.0 + sat.doppler_hz / 1575.42e6));
    cfg.prn = sat.prn;
    cfg.int_len = lengths[rng.below(4)];
    cfg.set_code_state();
    $display("start %s", cfg.describe());
    enable_epochs(256 * start, 163680);
    start_channel(cfg);
    checking = 1'b1;
    align();
    wait_round(start + 1);
    begin
      logic [31:0] status;
      step_name = "channel status";
      host.chan_status(cfg.chan, status);
      if (status[2:0] != 3'(ModeCa) || status[3] || status[4]
          || int'(status[15:8]) != generation[cfg.chan] % 256) begin
        note_error($sformatf("CHAN_STATUS %h after the install, expected mode 1 gen %0d", status,
                             generation[cfg.chan]));
      end
    end
    wait_round(start + span);
    settle(start + span);

    // the epoch at 256B latches the staged phases
    begin
      bit seen_start;
      seen_start = 1'b0;
      foreach (latch_log[k]) begin
        if (latch_log[k].chan == cfg.chan && latch_log[k].sample == 256 * start) begin
          seen_start = 1'b1;
          if (latch_log[k].nco.carr_int != cfg.carr_int
              || latch_log[k].nco.carr_frac != cfg.carr_frac
              || latch_log[k].nco.code_frac != cfg.code_frac
              || latch_log[k].nco.code_chip != 15'(cfg.code_chip)
              || latch_log[k].nco.code_period != 7'(cfg.code_period)) begin
            note_error($sformatf("latch at 256B %s differs from the staged phases",
                                 hwk_env_scoreboard::nco_text(latch_log[k].nco)));
          end
        end
      end
      if (!seen_start) note_error("no latch at the start sample 256B");
    end
    cross_check(cfg, start + span);
    if (sb.dumps_checked < span / (64 * int'(cfg.int_len)))
      note_error($sformatf("only %0d dumps compared", sb.dumps_checked));
  endtask

  // phase accumulators equal the sum of their increments across context switches
  task automatic test_nco_sum();
    int              channels;
    real             ratio;
    int              span;
    longint          round;
    longint          start;
    hwk_env_chan_cfg cfg;
    int              chan_list[$];

    if (!$value$plusargs("channels=%d", channels)) channels = 1;
    if (!$value$plusargs("ratio=%f", ratio)) ratio = 4.0;
    if (!$value$plusargs("blocks=%d", span)) span = 120;
    u_rf.set_ratio(ratio);
    reset_all();
    wait_cycles(int'(256 * 3 * ratio));
    current_round(round);
    start = round + 5;
    chan_list.push_back(rng.below(NumL1Channels));
    if (channels > 1) chan_list.push_back(NumL1Channels + rng.below(NumL1Channels));
    foreach (chan_list[k]) begin
      if (chan_list[k] < NumL1Channels) begin
        cfg = new_ca(chan_list[k], start + k, real'(rng.range(-5000, 5000)),
                     real'(rng.below(1023 * 16)) / 16.0);
        cfg.int_len = 1;
      end else begin
        cfg = new_cm(chan_list[k], start + k, real'(rng.range(-4000, 4000)));
      end
      cfg.code_rate = cfg.code_rate + rng.below(1 << 16) - (1 << 15);

      // rates far from any real signal exercise the wrap and sign handling
      if ($test$plusargs("wide_rates")) begin
        cfg.carr_rate = int'(rng.next32());
        cfg.code_rate = (1 << 27) + rng.below(3 << 27);
      end
      $display("start %s", cfg.describe());
      start_channel(cfg);
    end
    enable_epochs(256 * (start + 37) + rng.below(256), 163680);
    checking = 1'b1;
    align();
    wait_round(start + span);
    settle(start + span);
    if (seen_wbs_count[chan_list[0]] < span - 2) begin
      note_error($sformatf("only %0d write-backs of channel %0d", seen_wbs_count[chan_list[0]],
                           chan_list[0]));
    end
    if (latch_log.size() < channels) note_error("no epoch latch seen");
  endtask

  // code epoch, bit edge and measurement epoch on the first sample of a block
  task automatic test_events();
    hwk_env_chan_cfg cfg;
    longint          round;
    longint          start;
    longint          bit_edge;
    int              blocks_to_edge;
    int unsigned     lengths[6] = '{1, 2, 4, 5, 10, 20};
    bit              dump_seen;
    bit              epoch_seen;
    bit              latch_seen;
    int              edge_offset;
    int              sixteenths;

    if (!$value$plusargs("edge_offset=%d", edge_offset)) edge_offset = 0;
    sixteenths = (edge_offset + 15) / 16;
    u_rf.set_ratio(5.0);
    reset_all();
    wait_cycles(256 * 3 * 5);
    current_round(round);
    start = round + 5;
    blocks_to_edge = 20 + rng.below(30);
    cfg = new_ca(rng.below(NumL1Channels), start, 0.0, 0.0);
    cfg.code_rate = 32'h1000_0000;
    cfg.code_frac = (16 * sixteenths - edge_offset) << 28;
    cfg.code_period = CaPeriodsPerBit - 1;
    cfg.code_chip = CaLength - 16 * blocks_to_edge - sixteenths;
    cfg.int_len = lengths[rng.below(6)];
    cfg.set_code_state();
    bit_edge = 256 * (start + blocks_to_edge) + edge_offset;
    $display("start %s, bit edge at sample %0d", cfg.describe(), bit_edge);
    enable_epochs(bit_edge, 163680);
    start_channel(cfg);
    checking = 1'b1;
    align();
    wait_round(start + blocks_to_edge + 70);
    settle(start + blocks_to_edge + 70);

    dump_seen = 1'b0;
    epoch_seen = 1'b0;
    foreach (entry_log[k]) begin
      if (entry_log[k].entry.chan == cfg.chan && entry_log[k].entry.block == block_t'(bit_edge >> 8)
          && entry_log[k].entry.offset == offset_t'(bit_edge)) begin
        if (entry_log[k].entry.kind == EntryDump) begin
          dump_seen = 1'b1;
          if (epoch_seen) note_error("epoch entry before the dump on the same sample");
        end
        if (entry_log[k].entry.kind == EntryEpoch) epoch_seen = 1'b1;
      end
    end
    if (!dump_seen) note_error("no dump at the bit edge");
    if (!epoch_seen) note_error("no epoch entry at the bit edge");
    latch_seen = 1'b0;
    foreach (latch_log[k]) begin
      if (latch_log[k].chan == cfg.chan && latch_log[k].sample == bit_edge) begin
        latch_seen = 1'b1;
        if (latch_log[k].nco.code_chip != 0 || latch_log[k].nco.code_period != 0
            || latch_log[k].nco.code_frac != 0) begin
          note_error($sformatf("latch at the bit edge: %s",
                               hwk_env_scoreboard::nco_text(latch_log[k].nco)));
        end
      end
    end
    if (!latch_seen) note_error("no latch at the bit edge");
  endtask

  // an aided L2 channel while the L1 rate steps through zero Doppler
  task automatic test_doppler_zero();
    hwk_env_chan_cfg l1_cfg;
    hwk_env_chan_cfg l2_cfg;
    longint          round;
    longint          start;
    int              l1_chan;
    int              doppler_steps[$] = '{1000, 77, 1, 0, -1, -77, -1000};
    int              if_rate;
    longint          step_block[$];
    int              step_rate[$];
    writeback_t      l2_wbs[$];
    logic [1:0]      resp;
    int              checked_blocks = 0;

    u_rf.set_ratio(5.0);
    reset_all();
    if_rate = int'(longint'(IfL1Hz / SampleRateHz * 4294967296.0));
    host.write(RegL1IfRate, if_rate, resp);
    if (resp != RespOkay) note_error("L1_IF_RATE write refused");

    // The aiding terms of the L2 channel are written by the back end, so its model runs here.
    be_cfg = new();
    be_cfg.l1_if_rate = if_rate;
    be = new(be_cfg);
    foreach (models[chan]) begin
      models[chan] = new(chan);
      be.attach(chan, models[chan]);
    end

    wait_cycles(256 * 3 * 5);
    current_round(round);
    start = round + 5;
    l1_chan = rng.below(NumL1Channels);
    l1_cfg = new_ca(l1_chan, start, 0.0, 960.5);
    l1_cfg.carr_rate = if_rate + 5000;
    l1_cfg.hold = !$test$plusargs("l1_loop");
    start_channel(l1_cfg);
    l2_cfg = new_cm(l1_chan + NumL1Channels, start + 2, 0.0);
    l2_cfg.code_chip = L2CompositeLength - 16 * 30;
    l2_cfg.set_code_state();
    l2_cfg.aid_en = 1'b1;
    start_channel(l2_cfg);
    checking = 1'b1;
    align();

    // successive commits on the tracking L1 channel, each with a code epoch in its fourth block
    foreach (doppler_steps[k]) begin
      hwk_env_chan_cfg next;
      current_round(round);
      next = new_ca(l1_chan, round + 4, 0.0, 970.25);
      next.carr_rate = if_rate + doppler_steps[k];
      next.hold = !$test$plusargs("l1_loop");
      start_channel(next);
      step_block.push_back(round + 4);
      step_rate.push_back(doppler_steps[k]);
      wait_round(round + 10);
    end
    current_round(round);
    settle(round - 1);

    // the aided phase advance of every later block follows the aiding terms
    foreach (wb_log[l2_cfg.chan][k]) l2_wbs.push_back(wb_log[l2_cfg.chan][k]);
    for (int k = 1; k < l2_wbs.size(); k++) begin
      longint block;
      int     index;
      longint doppler;
      longint scaled;
      longint q;
      longint r;
      logic [63:0] want_phase;
      longint total;
      block = longint'(l2_wbs[k].block);
      index = -1;
      foreach (step_block[s]) if (step_block[s] <= block) index = s;
      if (longint'(l2_wbs[k-1].block) == block - 1 && $test$plusargs("show_aiding")) begin
        logic [63:0] advance;
        advance = {l2_wbs[k].dyn.nco.carr_int, l2_wbs[k].dyn.nco.carr_frac}
            - {l2_wbs[k-1].dyn.nco.carr_int, l2_wbs[k-1].dyn.nco.carr_frac}
            - 64'(256) * 64'(signed'(32'(l2_cfg.carr_rate)));
        $display("aided block %0d: advance beyond own rate %0d, remainder %0d", block,
                 signed'(advance), l2_wbs[k].dyn.nco.aid_rem);
      end
      if (index < 0 || longint'(l2_wbs[k-1].block) != block - 1) continue;
      checked_blocks++;
      doppler = step_rate[index];
      scaled = 60 * doppler;
      q = scaled / 77;
      if (scaled - 77 * q < 0) q = q - 1;
      r = scaled - 77 * q;
      total = longint'(l2_wbs[k-1].dyn.nco.aid_rem) + 256 * r;
      want_phase = {l2_wbs[k-1].dyn.nco.carr_int, l2_wbs[k-1].dyn.nco.carr_frac}
          + 64'(256) * 64'(signed'(32'(l2_cfg.carr_rate + int'(q)))) + 64'(total / 77);
      if ({l2_wbs[k].dyn.nco.carr_int, l2_wbs[k].dyn.nco.carr_frac} !== want_phase
          || longint'(l2_wbs[k].dyn.nco.aid_rem) != total % 77) begin
        note_error($sformatf("aided ch%0d block %0d (L1 Doppler %0d): phase %h rem %0d, expected %h rem %0d",
                             l2_cfg.chan, block, doppler,
                             {l2_wbs[k].dyn.nco.carr_int, l2_wbs[k].dyn.nco.carr_frac},
                             l2_wbs[k].dyn.nco.aid_rem, want_phase, total % 77));
        break;
      end
    end
    foreach (latch_log[k]) begin
      if (latch_log[k].chan == l2_cfg.chan) begin
        $display("aided latch at %0d: %s %s", latch_log[k].sample,
                 hwk_env_scoreboard::nco_text(latch_log[k].nco),
                 hwk_env_scoreboard::rates_text(latch_log[k].rates));
      end
    end
    if (checked_blocks < 40) note_error($sformatf("only %0d aided blocks checked", checked_blocks));
    expect_dumps_compared(l1_chan, 1 + doppler_steps.size());
    expect_dumps_compared(l2_cfg.chan);
  endtask

  // all channels enabled
  task automatic start_all(longint start, int unsigned spread);
    for (int chan = 0; chan < NumChannels; chan++) begin
      hwk_env_chan_cfg cfg;
      if (chan < NumL1Channels) begin
        cfg = new_ca(chan, start + rng.below(spread + 1), real'(rng.range(-4000, 4000)),
                     real'(rng.below(1023 * 16)) / 16.0);
        cfg.int_len = 1;
      end else begin
        cfg = new_cm(chan, start + rng.below(spread + 1), real'(rng.range(-3000, 3000)));
      end
      start_channel(cfg);
    end
  endtask

  // engine time with every channel at the true clock ratio
  task automatic test_engine_load();
    longint round;
    longint start;
    longint first_cycle;
    longint first_active;
    real    busy;
    int     rounds;

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
    u_rf.set_ratio(TrueSampleRatio);
    reset_all();
    wait_cycles(int'(256 * 2 * TrueSampleRatio));
    current_round(round);
    start = round + 8;
    start_all(start, 0);
    enable_epochs(256 * (start + 4) + rng.below(256), 163680);
    checking = 1'b1;
    align();
    wait_round(start + 2);
    first_cycle = mon_core_cycles;
    first_active = mon_ring_active_cycles;
    wait_round(start + 2 + rounds);
    busy = real'(mon_ring_active_cycles - first_active) / real'(mon_core_cycles - first_cycle);
    $display("engine busy %.1f%% of %0d cycles over %0d rounds with %0d channels (target 70%%)",
             100.0 * busy, mon_core_cycles - first_cycle, rounds, NumChannels);
    if (busy > 0.70) note_error($sformatf("engine busy %.1f%%, above 70%%", 100.0 * busy));
    settle(start + 2 + rounds);
    if (sb.latches_checked != NumChannels) begin
      note_error($sformatf("%0d epoch latches compared, expected one per channel",
                           sb.latches_checked));
    end
  endtask

  // more channels than the sample rate allows
  task automatic test_overrun();
    longint      round;
    longint      start;
    real         ratio;
    int          span;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] status;
    logic [39:0] flags;
    int          lowest_halted;

    if (!$value$plusargs("ratio=%f", ratio)) ratio = 4.0;
    if (!$value$plusargs("blocks=%d", span)) span = 260;
    u_rf.set_ratio(ratio);
    reset_all();
    wait_cycles(int'(256 * 2 * ratio));
    current_round(round);
    start = round + 10;
    start_all(start, 0);
    expect_write(RegIrqEnable, 32'h1, RespOkay, "enable OVERRUN");
    checking = 1'b1;
    align();
    while (irq !== 1'b1 && longint'(dut.sample_index) < 256 * (start + span)) wait_cycles(64);
    if (irq !== 1'b1) note_error("no OVERRUN interrupt");
    wait_block_written(start + span + 40);
    current_round(round);
    host.read_value(RegOverrunLo, low);
    host.read_value(RegOverrunHi, high);
    flags = {high[7:0], low};
    $display("overrun flags %h at round %0d", flags, round);
    expect_read(RegIrqStatus, 32'h1, 32'h1, RespOkay, "OVERRUN cause");
    lowest_halted = NumChannels;
    for (int chan = NumChannels - 1; chan >= 0 && flags[chan]; chan--) lowest_halted = chan;
    if (lowest_halted == NumChannels) note_error("no channel halted");
    for (int chan = 0; chan < lowest_halted; chan++) begin
      if (flags[chan]) note_error($sformatf("channel %0d halted below running channels", chan));
    end
    for (int chan = 0; chan < NumChannels; chan++) begin
      host.chan_status(chan, status);
      if (status[3] != flags[chan]) begin
        note_error($sformatf("CHAN_STATUS %0d halted bit %0d, overrun flag %0d", chan, status[3],
                             flags[chan]));
      end
      if (flags[chan]) sb.partial[chan] = 1'b1;
    end

    // clearing a flag does not restart the channel
    expect_write(RegOverrunHi, 32'h80, RespOkay, "clear overrun of channel 39");
    expect_read(RegOverrunHi, 32'h80, 32'h0, RespOkay, "overrun flag 39 cleared");
    host.chan_status(39, status);
    if (!status[3]) note_error("channel 39 restarted by clearing its overrun flag");
    settle(round - 1);
  endtask

  // a commit for a future block on a tracking channel
  task automatic test_recommit();
    hwk_env_chan_cfg first;
    hwk_env_chan_cfg second;
    hwk_env_chan_cfg third;
    longint          round;
    longint          start;
    longint          switch_block;
    longint          off_block;
    logic [31:0]     status;
    logic [1:0]      resp;
    int              chan;

    u_rf.set_ratio(5.0);
    reset_all();
    wait_cycles(256 * 3 * 5);
    current_round(round);
    start = round + 5;
    chan = rng.below(NumL1Channels);
    first = new_ca(chan, start, 1200.0, 333.5);
    start_channel(first);
    checking = 1'b1;
    align();
    wait_round(start + 8);

    current_round(round);
    switch_block = round + 12;
    second = new_ca(chan, switch_block, -2500.0, 17.75);
    second.int_len = 2;
    $display("switch to %s", second.describe());
    start_channel(second);
    host.chan_status(chan, status);
    if (!status[4]) note_error($sformatf("CHAN_STATUS %h shows no pending commit", status));
    if (status[15:8] != 8'(generation[chan] - 1)) begin
      note_error($sformatf("generation changed before the install: %h", status));
    end

    // a second commit while the first waits, then a late commit
    expect_write(RegIrqStatus, 32'h8, RespOkay, "clear COMMIT_REFUSED");
    third = new_ca(chan, switch_block + 4, 0.0, 1.5);
    begin
      int unsigned staged_errors;
      host.stage(third, staged_errors);
      if (staged_errors != 0) note_error("staging while a commit is pending refused");
    end
    host.commit(chan, resp);
    if (resp != RespSlverr) note_error("a second commit on a pending channel was accepted");
    expect_read(RegIrqStatus, 32'h8, 32'h8, RespOkay, "COMMIT_REFUSED after the second commit");
    expect_write(RegIrqStatus, 32'h8, RespOkay, "clear COMMIT_REFUSED");
    current_round(round);
    third.chan = (chan + 1) % NumL1Channels;
    third.start_block = round;
    begin
      int unsigned staged_errors;
      host.stage(third, staged_errors);
    end
    host.commit(third.chan, resp);
    if (resp != RespSlverr) note_error("a commit for a started block was accepted");
    expect_read(RegIrqStatus, 32'h8, 32'h8, RespOkay, "COMMIT_REFUSED after the late commit");
    host.chan_status(third.chan, status);
    if (status[2:0] != 0 || status[4]) note_error("a refused commit changed the channel status");

    wait_round(switch_block + 2);
    host.chan_status(chan, status);
    if (status[4] || status[15:8] != 8'(generation[chan])) begin
      note_error($sformatf("CHAN_STATUS %h after the switch, expected gen %0d", status,
                           generation[chan]));
    end
    wait_round(switch_block + 70);

    // switching the channel off stops its visits from the start block on
    current_round(round);
    off_block = round + 5;
    begin
      hwk_env_chan_cfg off;
      off = new();
      off.chan = chan;
      off.mode = ModeOff;
      off.prn = 1;
      off.start_block = off_block;
      start_channel(off);
    end
    wait_round(off_block + 6);
    host.chan_status(chan, status);
    if (status[2:0] != 0 || status[4]) note_error($sformatf("CHAN_STATUS %h after switching off",
                                                            status));
    settle(off_block + 5);
    foreach (sb.seen_wbs[chan][k]) begin
      if (longint'(sb.seen_wbs[chan][k].block) >= off_block) begin
        note_error($sformatf("channel visited in block %0d after switching off",
                             sb.seen_wbs[chan][k].block));
        break;
      end
    end

    // old configuration through B-1, new one from B
    foreach (entry_log[k]) begin
      if (entry_log[k].entry.chan == chan && entry_log[k].entry.kind == EntryDump) begin
        if (longint'(entry_log[k].entry.block) < switch_block
            && entry_log[k].entry.gen != 8'(first.gen)) begin
          note_error("dump before the switch carries the new generation");
        end
        if (longint'(entry_log[k].entry.block) >= switch_block
            && entry_log[k].entry.gen != 8'(second.gen)) begin
          note_error("dump after the switch carries the old generation");
        end
      end
    end
  endtask

  // measurement records through the dma writer into host memory
  typedef logic [63:0] record_words_t[8];

  function automatic void expected_record(int chan, longint sample, output record_words_t words,
                                          output record_words_t mask);
    hwk_env_chan_cfg cfg;
    nco_state_t      nco;
    iq_t             prompt;
    cfg = cfg_for(chan, sample >> 8);
    nco = hwk_env_nco_ref::at(cfg, sample);
    prompt = '0;
    foreach (model_dumps[chan][k]) begin
      longint dump_sample;
      dump_sample = 256 * longint'(model_dumps[chan][k].entry.block)
          + longint'(model_dumps[chan][k].entry.offset);
      if (dump_sample <= sample && model_dumps[chan][k].entry.gen == 8'(cfg.gen)) begin
        prompt = model_dumps[chan][k].acc[ArmPrompt][SlotCm];
      end
    end
    foreach (mask[k]) mask[k] = '1;
    words[0] = 64'(sample);
    words[1] = {nco.carr_int, nco.carr_frac};
    words[2] = {1'b0, nco.aid_rem, 1'b0, nco.code_period, 1'b0, nco.code_chip, nco.code_frac};
    words[3] = {cfg.code_rate, 32'(cfg.carr_rate)};
    words[4] = {prompt.q, prompt.i};
    words[5] = {16'd0, 3'd0, 5'(cfg.int_len), 1'b0, 7'd0, 32'd0};
    mask[5][63:48] = '0;
    words[6] = {32'd0, 8'b0000_0001, 8'(cfg.gen), 5'd0, 3'(cfg.mode), 2'd0, 6'(chan)};
    mask[6][28:25] = '0;
    mask[6][33:32] = '0;
    words[7] = '0;
    mask[7] = '0;
  endfunction

  task automatic test_dma();
    real             ratio;
    int              epochs;
    int              period;
    int              ring_size;
    int              inject_at;
    bit              full_ring;
    longint          round;
    longint          start;
    longint          first_epoch;
    logic [39:0]     base;
    logic [31:0]     value;
    int              channels[$];
    int              records_seen;
    int              okay_bursts;
    longint          last_epoch_number;
    bit              resumed = 1'b0;
    int              resume_epoch = 0;
    int              first_failure = -1;
    int              indexed_bursts = 0;
    int              count;
    longint          epoch_numbers[longint];
    int              resume_bursts = 0;
    longint          last_epoch;

    if (!$value$plusargs("ratio=%f", ratio)) ratio = 4.0;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 3;
    if (!$value$plusargs("epoch_period=%d", period)) period = 163680;
    if (!$value$plusargs("ring=%d", ring_size)) ring_size = 16;
    if (!$value$plusargs("inject=%d", inject_at)) inject_at = -1;
    full_ring = $test$plusargs("full");
    u_rf.set_ratio(ratio);
    u_mem.set_backpressure(60, 70, 50);
    if (inject_at >= 0) u_mem.inject_error(inject_at, rng.chance(50) ? RespSlverr : RespDecerr);
    reset_all();

    base = {8'h12, 32'h3456_7000} + 40'(64 * rng.below(32));
    expect_write(RegMeasBaseLo, base[31:0], RespOkay, "MEAS_BASE_LO");
    expect_write(RegMeasBaseHi, 32'(base[39:32]), RespOkay, "MEAS_BASE_HI");
    expect_write(RegMeasSize, 32'(ring_size), RespOkay, "MEAS_SIZE");
    expect_write(RegMeasRd, 32'd0, RespOkay, "MEAS_RD");
    expect_write(RegMeasCtrl, 32'd1, RespOkay, "MEAS_CTRL enable");
    expect_write(RegMeasSize, 32'(ring_size), RespSlverr, "MEAS_SIZE while enabled");
    expect_write(RegIrqEnable, 32'h00B0, RespOkay, "IRQ_ENABLE");

    wait_cycles(int'(256 * 3 * ratio));
    current_round(round);
    start = round + 6;
    if (!$value$plusargs("channels=%d", count)) count = 2 + rng.below(2);
    while (channels.size() < count) begin
      int chan;
      chan = rng.below(NumChannels);
      if (!(chan inside {channels})) channels.push_back(chan);
    end
    channels.sort();
    foreach (channels[k]) begin
      hwk_env_chan_cfg cfg;
      if (channels[k] < NumL1Channels) begin
        cfg = new_ca(channels[k], start, real'(rng.range(-3000, 3000)), 5.5 + 100.0 * k);
      end else begin
        cfg = new_cm(channels[k], start, real'(rng.range(-3000, 3000)));

        // the first CM dump falls between the first two epochs
        if (16 * (3 + period / 512) < L2CompositeLength) begin
          cfg.code_chip = L2CompositeLength - 16 * (3 + period / 512);
          cfg.set_code_state();
        end
      end
      $display("start %s", cfg.describe());
      start_channel(cfg);
    end
    first_epoch = 256 * (start + 3) + rng.below(256);
    enable_epochs(first_epoch, period);
    checking = 1'b1;
    align();

    // epochs complete, the host keeps the ring drained unless testing a full ring
    for (int epoch = 0; epoch < epochs; epoch++) begin
      longint epoch_sample;
      epoch_sample = first_epoch + longint'(epoch) * period;
      wait_round((epoch_sample >> 8) + 3);
      wait_cycles(3000);
      host.read_value(RegMeasWr, value);
      if (!full_ring) expect_write(RegMeasRd, value, RespOkay, "MEAS_RD update while enabled");
      if (inject_at >= 0 && !resumed) begin
        host.read_value(RegMeasCtrl, value);
        if (value[1]) begin
          expect_read(RegIrqStatus, 32'h80, 32'h80, RespOkay, "MEAS_DMA_ERR cause");
          host.read_value(RegMeasDrops, value);
          if (value == 0) note_error("no records counted as dropped after the error");
          expect_write(RegMeasCtrl, 32'h3, RespOkay, "clear the stopped bit");
          resumed = 1'b1;
          resume_bursts = u_mem.completed.size();
          resume_epoch = epoch;
        end
      end
    end
    settle((first_epoch + longint'(epochs - 1) * period) / 256 + 2);

    // every record written with OKAY matches its epoch and channel
    records_seen = 0;
    okay_bursts = 0;
    last_epoch_number = -1;
    foreach (u_mem.completed[k]) begin
      record_words_t words;
      record_words_t want;
      record_words_t mask;
      int            chan;
      if (u_mem.completed[k].resp != RespOkay) continue;
      okay_bursts++;
      words = u_mem.completed[k].data;
      chan = int'(words[6][5:0]);
      if (chan >= NumChannels || cfg_for(chan, longint'(words[0] >> 8)) == null) begin
        note_error($sformatf("record %0d for channel %0d that was not started", k, chan));
        continue;
      end
      if ((u_mem.completed[k].addr - base) % 64 != 0
          || (u_mem.completed[k].addr - base) / 64 >= 40'(ring_size)) begin
        note_error($sformatf("record written at %h outside the ring", u_mem.completed[k].addr));
      end
      expected_record(chan, longint'(words[0]), want, mask);
      for (int word = 0; word < 8; word++) begin
        if ((words[word] & mask[word]) !== (want[word] & mask[word])) begin
          note_error($sformatf("record ch%0d epoch %0d word %0d: %h, expected %h", chan,
                               words[0], word, words[word] & mask[word], want[word] & mask[word]));
        end
      end
      if (longint'(words[7][31:0]) < last_epoch_number) begin
        note_error("record epoch numbers go backwards");
      end
      last_epoch_number = longint'(words[7][31:0]);
      if (epoch_numbers.exists(longint'(words[0])) && epoch_numbers[longint'(words[0])]
          != longint'(words[7][31:0])) begin
        note_error($sformatf("records of epoch %0d carry different epoch numbers", words[0]));
      end
      epoch_numbers[longint'(words[0])] = longint'(words[7][31:0]);
      records_seen++;
    end

    // one epoch number per set, counting up by one
    begin
      longint previous_sample;
      longint sample;
      previous_sample = -1;
      if (epoch_numbers.first(sample)) begin
        do begin
          if (previous_sample >= 0 && (sample - previous_sample) % period == 0
              && epoch_numbers[sample] - epoch_numbers[previous_sample]
              != (sample - previous_sample) / period) begin
            note_error($sformatf("epoch %0d numbered %0d after epoch %0d numbered %0d", sample,
                                 epoch_numbers[sample], previous_sample,
                                 epoch_numbers[previous_sample]));
          end
          previous_sample = sample;
        end while (epoch_numbers.next(sample));
      end
    end
    $display("%0d records in the ring, %0d bursts", records_seen, u_mem.completed.size());

    host.read_value(RegMeasDrops, value);
    if (full_ring) begin
      if (records_seen != ring_size - 1) begin
        note_error($sformatf("%0d records written into a ring of %0d", records_seen, ring_size));
      end
      if (int'(value) != epochs * channels.size() - records_seen) begin
        note_error($sformatf("MEAS_DROPS %0d, expected %0d", value,
                             epochs * channels.size() - records_seen));
      end
      expect_read(RegIrqStatus, 32'h20, 32'h20, RespOkay, "MEAS_DROP cause");
      expect_write(RegMeasCtrl, 32'h5, RespOkay, "clear MEAS_DROPS");
      expect_read(RegMeasDrops, '1, 32'd0, RespOkay, "MEAS_DROPS cleared");
    end else if (inject_at >= 0) begin
      // responses after the failed burst do not move the write index until the resume
      foreach (u_mem.completed[k]) begin
        if (u_mem.completed[k].resp != RespOkay && first_failure < 0) first_failure = k;
        if (u_mem.completed[k].resp == RespOkay && (first_failure < 0 || k >= resume_bursts)) begin
          indexed_bursts++;
        end
      end
      if (!resumed) note_error("the ring never stopped on the injected error");
      if (resume_epoch < epochs - 1 && u_mem.completed.size() <= resume_bursts) begin
        note_error("no records after the ring resumed");
      end
      expect_read(RegMeasCtrl, 32'h2, 32'h0, RespOkay, "ring running after the resume");
      host.read_value(RegMeasWr, value);
      if (int'(value) != indexed_bursts % ring_size) begin
        note_error($sformatf("MEAS_WR %0d, expected %0d from the OKAY bursts outside the stop",
                             value, indexed_bursts % ring_size));
      end
    end else begin
      if (value != 0) note_error($sformatf("MEAS_DROPS %0d with a drained ring", value));
      if (records_seen != epochs * channels.size()) begin
        note_error($sformatf("%0d records, expected %0d", records_seen,
                             epochs * channels.size()));
      end
      host.read_value(RegEpochCount, value);
      if (int'(value) != epochs) note_error($sformatf("EPOCH_COUNT %0d after %0d epochs", value,
                                                      epochs));
      expect_read(RegIrqStatus, 32'h10, 32'h10, RespOkay, "EPOCH cause");
    end

    // the record view holds the last set
    last_epoch = first_epoch + longint'(epochs - 1) * period;
    begin
      logic [31:0] sequence_before;
      logic [31:0] sequence_after;
      host.read_value(RegViewSeq, sequence_before);
      foreach (channels[k]) begin
        record_words_t view;
        record_words_t want;
        record_words_t mask;
        for (int word = 0; word < 16; word++) begin
          host.read_value(RegRecordView + 16'(64 * channels[k] + 4 * word), value);
          if (word % 2 == 0) view[word/2][31:0] = value;
          else view[word/2][63:32] = value;
        end
        expected_record(channels[k], last_epoch, want, mask);
        for (int word = 0; word < 8; word++) begin
          if ((view[word] & mask[word]) !== (want[word] & mask[word])) begin
            note_error($sformatf("record view ch%0d word %0d: %h, expected %h", channels[k], word,
                                 view[word] & mask[word], want[word] & mask[word]));
          end
        end
      end
      host.read_value(RegViewSeq, sequence_after);
      if (sequence_after != sequence_before) note_error("VIEW_SEQ moved during the view reads");
    end
    foreach (channels[k]) expect_dumps_compared(channels[k]);
  endtask

  // each reset alone under traffic, with a register access in the first cycle after it
  task automatic first_cycle_access(logic [15:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    logic [1:0]  resp;
    int unsigned edges = 1;
    axil.araddr = addr;
    axil.arvalid = 1'b1;
    host.settle();
    while (!axil.arready) begin
      @(negedge clk_core);
      host.settle();
      edges++;
    end
    @(negedge clk_core);
    axil.arvalid = 1'b0;
    $display("%s: AR transfer on core clock edge %0d after the reset ends", what, edges);
    host.take_r(data, resp);
    if (resp != RespOkay || data != want) begin
      note_error($sformatf("%s: read %h gave %h resp %0d", what, addr, data, resp));
    end
  endtask

  task automatic test_reset();
    hwk_env_chan_cfg cfg;
    longint          round;
    longint          start;
    longint unsigned index_before;
    longint unsigned index_after;
    logic [31:0]     value;

    u_rf.set_ratio(5.0);
    reset_all();
    expect_write(RegMeasBaseLo, 32'h0004_0000, RespOkay, "MEAS_BASE_LO");
    expect_write(RegMeasSize, 32'd16, RespOkay, "MEAS_SIZE");
    expect_write(RegMeasCtrl, 32'd1, RespOkay, "MEAS_CTRL enable");
    wait_cycles(256 * 3 * 5);
    current_round(round);
    start = round + 5;
    cfg = new_ca(rng.below(NumL1Channels), start, 500.0, 44.0);
    start_channel(cfg);
    expect_write(RegIrqEnable, 32'h2, RespOkay, "enable SAMPLE_LOSS");
    enable_epochs(256 * (start + 45) + rng.below(256), 163680);
    checking = 1'b1;
    align();
    wait_round(start + 25);

    // sample reset alone
    settle(start + 24);
    host.read_sample_index(index_before);
    @(negedge clk_sample);
    rst_sample_n = 1'b0;
    repeat (40) @(negedge clk_sample);
    @(negedge clk_core);
    rst_sample_n = 1'b1;
    first_cycle_access(RegIrqEnable, 32'h2, "access after the sample reset");

    // lost samples move index 0 within the history, so stop comparing until the core reset
    use_model = 1'b0;
    mon_keep_streams = 1'b0;
    mon_streams.delete();
    wait_cycles(256 * 6 * 5);
    host.read_sample_index(index_after);
    if (index_after <= index_before) begin
      note_error($sformatf("sample index %0d after the sample reset, %0d before", index_after,
                           index_before));
    end
    expect_read(RegSpStatus, 32'h2, 32'h2, RespOkay, "sample loss flag");
    expect_read(RegIrqStatus, 32'h2, 32'h2, RespOkay, "SAMPLE_LOSS cause");
    if (irq !== 1'b1) note_error("irq_o low with SAMPLE_LOSS enabled");
    host.chan_status(cfg.chan, value);
    if (value[2:0] != 3'(ModeCa)) note_error("channel lost by the sample reset");

    // the epoch record carries the loss, and its burst is held in flight for the core reset
    u_mem.set_backpressure(2, 2, 2);
    while (!(m_awvalid === 1'b1 || m_wvalid === 1'b1)) begin
      if (longint'(dut.round) > start + 60) begin
        note_error("no record burst after the epoch");
        break;
      end
      @(posedge clk_core);
    end
    host.read_value(RegRecordView + 16'(64 * cfg.chan + 4 * 12), value);
    if (!value[30] || !value[24]) begin
      note_error($sformatf("record view word 6 low half %h lacks valid or sample loss", value));
    end
    expect_write(RegSpStatus, 32'h2, RespOkay, "clear sample loss");
    expect_read(RegSpStatus, 32'h2, 32'h0, RespOkay, "sample loss cleared");
    if (!(m_awvalid === 1'b1 || m_wvalid === 1'b1 || m_bready === 1'b1)) begin
      note_error("the record burst ended before the core reset");
    end

    // core reset alone
    checking = 1'b0;
    @(negedge clk_core);
    rst_core_n = 1'b0;
    wait_cycles(300);
    u_mem.set_backpressure(100, 100, 100);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    align_base = longint'(gen.hist_l1.size()) - 8;
    first_cycle_access(RegId, IdValue, "access after the core reset");
    expect_read(RegIrqEnable, '1, 32'd0, RespOkay, "IRQ_ENABLE after the core reset");
    expect_read(RegMeasCtrl, '1, 32'd0, RespOkay, "MEAS_CTRL after the core reset");
    expect_read(RegMeasWr, '1, 32'd0, RespOkay, "MEAS_WR after the core reset");
    expect_read(RegSpStatus, '1, 32'd0, RespOkay, "SP_STATUS after the core reset");
    host.chan_status(cfg.chan, value);
    if (value[2:0] != 0) note_error($sformatf("CHAN_STATUS %h after the core reset", value));
    host.read_sample_index(index_after);
    if (index_after > 300 + 64) begin
      note_error($sformatf("sample index %0d shortly after the core reset", index_after));
    end

    // a fresh start after the core reset is bit exact again
    mon_clear();
    sb = new();
    foreach (models[chan]) begin
      models[chan] = null;
      installs[chan].delete();
      running_cfg[chan].delete();
      model_dumps[chan].delete();
    end
    entry_log.delete();
    latch_log.delete();
    sample_offset = -1;
    model_block = -1;
    epoch_enabled = 1'b0;
    use_model = 1'b1;
    wait_cycles(256 * 3 * 5);
    current_round(round);
    cfg = new_ca(rng.below(NumL1Channels), round + 5, -700.0, 12.0);
    start_channel(cfg);
    checking = 1'b1;
    align();
    wait_round(round + 80);
    settle(round + 80);
    if (sb.wbs_checked < 60) note_error($sformatf("only %0d write-backs after the core reset",
                                                  sb.wbs_checked));
  endtask

  // a sample clock faster than the core overflows the sample fifo
  task automatic test_overflow();
    longint round;
    longint unsigned index_before;
    longint unsigned index_after;

    needs_dumps = 1'b0;
    u_rf.set_ratio(4.0);
    reset_all();
    expect_write(RegIrqEnable, 32'h4, RespOkay, "enable FIFO_OVERFLOW");
    wait_cycles(256 * 4 * 3);
    expect_read(RegSpStatus, '1, 32'd0, RespOkay, "SP_STATUS before the overflow");
    if (irq !== 1'b0) note_error("irq_o high before the overflow");
    host.read_sample_index(index_before);
    u_rf.set_ratio(0.5);
    wait_cycles(400);
    u_rf.set_ratio(4.0);
    wait_cycles(256 * 4 * 2);
    expect_read(RegSpStatus, 32'h3, 32'h3, RespOkay, "overflow and sample loss flags");
    expect_read(RegIrqStatus, 32'h4, 32'h4, RespOkay, "FIFO_OVERFLOW cause");
    if (irq !== 1'b1) note_error("irq_o low with FIFO_OVERFLOW set and enabled");
    expect_write(RegSpStatus, 32'h3, RespOkay, "clear SP_STATUS");
    expect_read(RegSpStatus, 32'h3, 32'h0, RespOkay, "SP_STATUS cleared");
    expect_write(RegIrqStatus, 32'h4, RespOkay, "clear FIFO_OVERFLOW");
    wait_cycles(4);
    if (irq !== 1'b0) note_error("irq_o high after FIFO_OVERFLOW was cleared");
    host.read_sample_index(index_after);
    if (index_after <= index_before) note_error("sample index stopped after the overflow");
    current_round(round);
    wait_round(round + 3);
    expect_read(RegSpStatus, 32'h3, 32'h0, RespOkay, "no overflow at four cycles per sample");
  endtask

  // every channel dumps in one round at the true clock ratio, with tokens, a marker and aiding
  task automatic test_dump_round();
    longint round;
    longint start;
    longint dump_round;
    longint epoch_sample;
    longint last_round;
    longint round_start_cycle = -1;
    longint last_busy_cycle = 0;
    longint prev_active = 0;
    longint worst_span = 0;
    longint worst_span_round = -1;
    longint last_release = -1;
    longint dump_push_cycle[NumChannels];
    longint worst_dump_cycles = 0;
    longint seen_round = -1;
    int     dumps_in_back_end = 0;
    int     dumps = 0;
    int     tokens = 0;
    int     markers = 0;
    int     ctl_writes = 0;
    int     l2_writes = 0;
    int     search_dumps = 0;
    bit     watching = 1'b1;
    int     l2_channels = NumChannels - NumL1Channels;

    u_rf.set_ratio(TrueSampleRatio);
    reset_all();
    wait_cycles(int'(256 * 2 * TrueSampleRatio));
    current_round(round);
    start = round + 8;

    // the C/A epochs and the CM period ends all fall on one sample, 522.75 chips of 16 samples
    // after the start of block start
    for (int chan = 0; chan < NumChannels; chan++) begin
      hwk_env_chan_cfg cfg;
      if (chan < NumL1Channels) begin
        cfg = new_ca(chan, start, 0.0, 500.25);
        cfg.carr_rate += rng.range(-200000, 200000);
      end else begin
        cfg = new_cm(chan, start + 1, 0.0);
        cfg.code_chip = L2CompositeLength - 507;
        cfg.code_frac = 32'h4000_0000;
        cfg.set_code_state();
        cfg.aid_en = 1'b1;
        // half the L2 channels search for the CL code, so that their dumps also run the
        // handover metrics
        if (chan >= NumL1Channels + l2_channels / 2) cfg.mode = ModeClSearch;
        model_skip[chan] = 1'b1;
        sb.ignore[chan] = 1'b1;
      end
      cfg.hold = 1'b0;
      start_channel(cfg);
    end
    epoch_sample = 256 * start + 8364;
    dump_round = epoch_sample / 256;
    enable_epochs(epoch_sample + rng.range(-100, 60), 163680);
    checking = 1'b1;

    // round spans, queue entries and control writes
    fork
      while (watching) begin
        @(posedge clk_core);
        if (!rst_core_n) continue;
        if (mon_ring_active_cycles != prev_active) last_busy_cycle = cycle;
        prev_active = mon_ring_active_cycles;
        if (longint'(dut.round) != seen_round) begin
          if (round_start_cycle >= 0 && seen_round > start) begin
            if (last_busy_cycle - round_start_cycle + 1 > worst_span) begin
              worst_span = last_busy_cycle - round_start_cycle + 1;
              worst_span_round = seen_round;
            end
            if (dumps_in_back_end != 0) begin
              note_error($sformatf("%0d dumps of round %0d still in the back end when round %0d starts",
                                   dumps_in_back_end, seen_round, dut.round));
            end
          end
          seen_round = longint'(dut.round);
          round_start_cycle = cycle;
        end
        if (dut.u_be.be_valid_i && dut.u_be.be_ready_o) begin
          if (dut.u_be.be_entry_i.kind == EntryDump) begin
            dumps_in_back_end++;
            dump_push_cycle[dut.u_be.be_entry_i.chan] = cycle;
          end
          if (longint'(dut.round) == dump_round) begin
            case (dut.u_be.be_entry_i.kind)
              EntryDump: dumps++;
              EntryEpoch: tokens++;
              default: ;
            endcase
          end
          if (dut.u_be.be_entry_i.kind == EntryMarker
              && longint'(dut.u_be.be_entry_i.block) == dump_round) begin
            markers++;
          end
        end
        if (dut.u_be.u_track.lock_send && dut.u_be.u_track.lock_in.mode == ModeClSearch
            && longint'(dut.u_be.u_track.lock_in.block) == dump_round) begin
          search_dumps++;
        end
        if (dut.u_be.release_valid_o) begin
          dumps_in_back_end--;
          if (cycle - dump_push_cycle[dut.u_be.release_chan_o] > worst_dump_cycles) begin
            worst_dump_cycles = cycle - dump_push_cycle[dut.u_be.release_chan_o];
          end
          if (longint'(dut.round) == dump_round) last_release = cycle - round_start_cycle;
        end
        if (dut.u_be.ctl_wr_valid_o && dut.u_be.ctl_wr_ready_i && longint'(dut.round) == dump_round)
        begin
          ctl_writes++;
          if (32'(dut.u_be.ctl_wr_o.chan) >= NumL1Channels) l2_writes++;
        end
      end
    join_none

    align();
    last_round = dump_round + 3;
    wait_round(last_round);
    watching = 1'b0;
    $display("round %0d: %0d dumps, %0d epoch tokens, %0d markers, %0d control writes (%0d to L2)",
             dump_round, dumps, tokens, markers, ctl_writes, l2_writes);
    $display("worst round span %0d cycles in round %0d (budget %0d of %0d)", worst_span,
             worst_span_round, 40 * 132, int'(256.0 * TrueSampleRatio));
    $display("longest dump from queue to release %0d cycles, last release %0d cycles into round %0d",
             worst_dump_cycles, last_release, dump_round);
    $display("%0d dumps of round %0d in CL search", search_dumps, dump_round);
    if (search_dumps != l2_channels / 2) begin
      note_error($sformatf("%0d CL search dumps in round %0d", search_dumps, dump_round));
    end
    if (dumps != NumChannels) note_error($sformatf("%0d dumps in round %0d", dumps, dump_round));
    if (tokens != NumChannels) note_error($sformatf("%0d epoch tokens in round %0d", tokens, dump_round));
    if (markers != 1) note_error($sformatf("%0d markers for round %0d", markers, dump_round));
    if (l2_writes != 2 * l2_channels || ctl_writes != NumChannels + l2_channels) begin
      note_error($sformatf("%0d control writes, %0d to L2, in round %0d", ctl_writes, l2_writes,
                           dump_round));
    end
    if (worst_span > 40 * 132) begin
      note_error($sformatf("round %0d took %0d cycles", worst_span_round, worst_span));
    end
    settle(last_round - 2);
  endtask

  task automatic run_test();
    case (test_name)
      "regs": test_regs();
      "ca_open": test_ca_open();
      "nco_sum": test_nco_sum();
      "events": test_events();
      "doppler_zero": test_doppler_zero();
      "engine_load": test_engine_load();
      "overrun": test_overrun();
      "recommit": test_recommit();
      "dma": test_dma();
      "reset": test_reset();
      "overflow": test_overflow();
      "dump_round": test_dump_round();
      "acq_search": test_acq_search();
      "acq_rules": test_acq_rules();
      "acq_resets": test_acq_resets();
      "acq_length_one": test_acq_length_one();
      "host_errors": test_host_errors();
      "strobes": test_strobes();
      default: fail_now($sformatf("unknown test %s", test_name));
    endcase
  endtask
