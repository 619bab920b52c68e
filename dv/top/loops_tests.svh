  // pull-in, lock, bit sync and bit-exact dumps, latches and records
  task automatic test_closed_loop();
    real           carrier_error;
    real           code_error_chips;
    int            blocks;
    longint        start;
    record_words_t words;
    lock_out_t lock;

    if (!$value$plusargs("carrier_error=%f", carrier_error)) carrier_error = 200.0;
    if (!$value$plusargs("code_error=%f", code_error_chips)) code_error_chips = 0.3;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 2700;
    if (rng.chance(50)) carrier_error = -carrier_error;
    if (rng.chance(50)) code_error_chips = -code_error_chips;
    u_rf.set_ratio(4.0);
    sat = new_sat(55.0);
    alternate_bits(sat);
    gen.add(sat);
    reset_all();
    program_loops(2, 4, 1, 1, 2);
    start_tracking(carrier_error, code_error_chips);
    start = longint'(track_cfg.start_block);
    run_until(start + blocks);
    settle(start + blocks);

    check_records(words);
    lock = last_lock();
    $display("model lock: state %0d pl %0d cl %0d bs %0d cn0 %0.2f dB-Hz", lock.flags.state,
             lock.flags.phase_lock, lock.flags.code_lock, lock.flags.bit_sync,
             real'(lock.cn0) / 256.0);
    if (lock.flags.state != LockPll || !lock.flags.code_lock || !lock.flags.bit_sync) begin
      note_error($sformatf("no lock after %0d blocks: state %0d cl %0d bs %0d", blocks,
                           lock.flags.state, lock.flags.code_lock, lock.flags.bit_sync));
    end
    if (words[6][33:32] != 2'(LockPll) || !words[6][26] || !words[6][27]) begin
      note_error($sformatf("last record shows no lock: state %0d cl %0d bs %0d", words[6][33:32],
                           words[6][26], words[6][27]));
    end
    check_track(5.0, 0.05, 1'b1);
    if (records_checked < 2) note_error($sformatf("only %0d records compared", records_checked));
    if (sb.dumps_checked < blocks / 64 / 2) begin
      note_error($sformatf("only %0d dumps compared", sb.dumps_checked));
    end
  endtask

  // A carrier step past the Costas capture range raises slip in the next record. Later records
  // can carry slip again when the step also drops the PLL, so only the model checks those.
  task automatic test_slip();
    int            blocks;
    real           step;
    longint        lock_block;
    longint        step_sample;
    longint        slip_epoch;
    longint        end_block;
    record_words_t words;
    int            flagged;

    if (!$value$plusargs("step=%f", step)) step = 0.3;
    u_rf.set_ratio(4.0);
    sat = new_sat(55.0);
    gen.add(sat);
    reset_all();
    program_loops(2, 4, 255, 1, 20);
    start_tracking(50.0, 0.1);
    wait_pll(3, longint'(track_cfg.start_block) + 3000, lock_block);
    if (lock_block < 0) begin
      note_error("no PLL before the phase step");
      return;
    end

    // put the step at least 3 ms ahead of the next epoch
    step_sample = longint'(gen.hist_l1.size()) - sample_offset + 4096;
    slip_epoch = first_epoch + ((step_sample - first_epoch) / EpochPeriod + 1) * EpochPeriod;
    if (slip_epoch - step_sample < 3 * 16368) begin
      step_sample += 4 * 16368;
      slip_epoch += EpochPeriod;
    end
    sat.add_phase_step(step_sample + sample_offset, step);
    $display("PLL from block %0d, step of %0.2f cycle at sample %0d, epoch %0d", lock_block,
             step, step_sample, slip_epoch);
    end_block = (slip_epoch + EpochPeriod) / 256 + 4;
    run_until(end_block);
    settle(end_block);

    check_records(words);
    flagged = 0;
    foreach (u_mem.completed[k]) begin
      longint sample;
      bit     slip;
      if (u_mem.completed[k].resp != RespOkay) continue;
      if (int'(u_mem.completed[k].data[6][5:0]) != int'(track_cfg.chan)) continue;
      sample = longint'(u_mem.completed[k].data[0]);
      slip = u_mem.completed[k].data[6][28];
      if (sample == slip_epoch && !slip) begin
        note_error($sformatf("record of epoch %0d after the step at %0d has no slip", sample,
                             step_sample));
      end
      if (sample == slip_epoch) flagged++;
      if (sample > 256 * lock_block && sample < step_sample && slip) begin
        note_error($sformatf("record of epoch %0d before the step has slip", sample));
      end
    end
    if (flagged != 1) note_error($sformatf("%0d records of the slip epoch %0d", flagged,
                                           slip_epoch));
  endtask

  // An epoch at offset 40 and a dump near offset 200 of the same block. The period of 16 ms is a
  // whole number of both blocks and code periods, so every later epoch repeats the case.
  task automatic test_epoch_before_dump();
    localparam longint Period = 16 * 16368;
    int     epochs;
    int     chan;
    int     cases;
    longint round;
    longint dump_sample;
    longint target;
    longint end_block;
    record_words_t words;

    if (!$value$plusargs("epochs=%d", epochs)) epochs = 2;
    u_rf.set_ratio(4.0);
    sat = new_sat(50.0);
    sat.doppler_hz = 0.0;
    gen.add(sat);
    reset_all();
    program_loops(2, 4, 1, 1, 2);
    start_tracking(0.0, 0.0, 1'b0);
    chan = int'(track_cfg.chan);

    step_name = "waiting for the first dumps";
    while (model_dumps[chan].size() < 2) begin
      wait_cycles(4096);
      keep_up();
    end
    dump_sample = 256 * longint'(model_dumps[chan][$].entry.block)
        + longint'(model_dumps[chan][$].entry.offset);
    current_round(round);
    target = dump_sample;
    while (target < 256 * (round + 12) || target % 256 < 192 || target % 256 >= 208) begin
      target += 16368;
    end
    first_epoch = 256 * (target / 256) + 40;
    $display("last dump at %0d, epochs from %0d every %0d samples, dump expected at %0d",
             dump_sample, first_epoch, Period, target);
    enable_epochs(first_epoch, Period);
    end_block = (first_epoch + (epochs - 1) * Period) / 256 + 4;
    run_until(end_block);
    settle(end_block);
    check_records(words);

    // count the records whose block holds a later dump of the channel
    cases = 0;
    foreach (u_mem.completed[k]) begin
      longint sample;
      if (u_mem.completed[k].resp != RespOkay) continue;
      if (int'(u_mem.completed[k].data[6][5:0]) != chan) continue;
      sample = longint'(u_mem.completed[k].data[0]);
      foreach (model_dumps[chan][j]) begin
        longint at;
        at = 256 * longint'(model_dumps[chan][j].entry.block)
            + longint'(model_dumps[chan][j].entry.offset);
        if (at > sample && at / 256 == sample / 256) begin
          $display("epoch %0d (offset %0d) and dump %0d (offset %0d) in block %0d", sample,
                   sample % 256, at, at % 256, sample / 256);
          cases++;
        end
      end
    end
    if (cases < epochs) note_error($sformatf("%0d of %0d epochs had a later dump in their block",
                                             cases, epochs));
    if (records_checked < epochs) note_error($sformatf("only %0d records compared",
                                                       records_checked));
  endtask
