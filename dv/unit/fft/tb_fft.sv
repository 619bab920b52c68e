module tb_fft;

  import hwk_pkg::*;
  import hwk_model_fft_pkg::*;
  import tb_fft_pkg::*;

  logic clk;

  tb_fft_if bus (.clk(clk));

  hwk_fft_top u_dut (
      .clk_i      (clk),
      .rst_ni     (bus.rst_n),
      .sched_fwd_i(bus.sched_fwd),
      .sched_inv_i(bus.sched_inv),
      .in_valid_i (bus.in_valid),
      .in_meta_i  (bus.in_meta),
      .in_data_i  (bus.in_data),
      .out_valid_o(bus.out_valid),
      .out_first_o(bus.out_first),
      .out_meta_o (bus.out_meta),
      .out_exp_o  (bus.out_exp),
      .out_sat_o  (bus.out_sat),
      .out_data_o (bus.out_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  fft_driver           driver;
  fft_monitor          monitor;
  fft_scoreboard       scoreboard;
  fft_stimulus         stimulus;
  int unsigned         seed;
  string               test_name;
  string               case_dir;
  int                  failures;
  int                  expected_frames;

  // output valid and first follow the input exactly FftLatency cycles later
  logic          [1:0] history         [FftLatency];
  int                  history_index;
  int                  input_word;
  int                  framing_errors;

  always @(posedge clk) begin
    logic [1:0] expected;
    if (!bus.rst_n) begin
      foreach (history[k]) history[k] = 2'b00;
      input_word = 0;
    end else begin
      expected = history[history_index];
      if ({bus.out_valid, bus.out_first} != expected) begin
        framing_errors++;
        if (framing_errors <= 10) begin
          $display("error: out_valid_o %b out_first_o %b in cycle %0d, expected %b %b",
                   bus.out_valid, bus.out_first, bus.cycle, expected[1], expected[0]);
        end
      end
      history[history_index] = {bus.in_valid, bus.in_valid && input_word == 0};
      if (bus.in_valid) input_word = (input_word + 1) % FftWords;
    end
    history_index = (history_index + 1) % FftLatency;
  end

  task automatic fail(string message);
    failures++;
    $display("error: %s", message);
  endtask

  task automatic finish();
    if (monitor != null) failures += monitor.errors;
    if (scoreboard != null) failures += scoreboard.errors;
    failures += framing_errors;
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED %0d errors", failures);
    $finish;
  endtask

  function automatic fft_frame copy_case(fft_case source, fft_sched_t sched_fwd,
                                         fft_sched_t sched_inv);
    fft_frame frame;
    frame = new();
    frame.data = source.data;
    frame.meta.inverse = source.inverse;
    frame.meta.tag = FftTagW'(source.level);
    frame.sched_fwd = sched_fwd;
    frame.sched_inv = sched_inv;
    frame.kind = "case";
    return frame;
  endfunction

  // wait for every queued frame, then for a latency and a frame of quiet
  task automatic drain(longint limit);
    longint start;
    start = bus.cycle;
    while (scoreboard.frames < expected_frames) begin
      @(negedge clk);
      if (bus.cycle - start > limit) begin
        fail($sformatf("%0d of %0d frames came out", scoreboard.frames, expected_frames));
        return;
      end
    end
    repeat (FftLatency + FftWords) @(negedge clk);
    if (scoreboard.frames != expected_frames) begin
      fail($sformatf("%0d frames came out, %0d sent", scoreboard.frames, expected_frames));
    end
  endtask

  task automatic send(fft_frame frame);
    driver.frames.put(frame);
    expected_frames++;
  endtask

  // random frames, directions, gaps and schedules
  task automatic test_random();
    int count;
    int gap_percent;
    int max_gap;
    int sched_percent;
    bit alternate;
    bit inverse;
    longint cycles;
    longint start;
    if (!$value$plusargs("frames=%d", count)) count = 24;
    if (!$value$plusargs("gap_pct=%d", gap_percent)) gap_percent = 50;
    if (!$value$plusargs("max_gap=%d", max_gap)) max_gap = 700;
    if (!$value$plusargs("sched_pct=%d", sched_percent)) sched_percent = 30;
    alternate = $test$plusargs("alternate");
    inverse   = 1'b0;
    for (int f = 0; f < count; f++) begin
      fft_frame frame;
      inverse = alternate ? !inverse : stimulus.random.range(0, 1) == 1;
      frame   = stimulus.make(inverse);
      if (stimulus.random.range(0, 99) < sched_percent) begin
        frame.sched_fwd = fft_sched_t'(stimulus.random.next());
        frame.sched_inv = fft_sched_t'(stimulus.random.next());
      end
      frame.gap = 0;
      if (stimulus.random.range(0, 99) < gap_percent) frame.gap = stimulus.random.range(1, max_gap);
      send(frame);
    end
    start = bus.cycle;
    drain(longint'(count) * (FftWords + max_gap) + 4 * FftLatency);
    cycles = bus.cycle - start;
    $display("%0d frames, %0d saturated, latency %0d to %0d cycles, %0d output words in %0d cycles",
             scoreboard.frames, scoreboard.saturated, scoreboard.latency_min,
             scoreboard.latency_max, monitor.valid_cycles, cycles);
    foreach (scoreboard.tally[key]) $display("%5d  %s", scoreboard.tally[key], key);
    if (count >= 200) begin
      string kinds[] = '{
          "noise",
          "tone",
          "full",
          "sparse",
          "extreme",
          "constant",
          "zero",
          "minus_one"
      };
      foreach (kinds[k]) begin
        int seen;
        seen = 0;
        foreach (scoreboard.tally[key]) begin
          if (key.substr(0, kinds[k].len()) == {kinds[k], " "}) seen += scoreboard.tally[key];
        end
        if (seen == 0) fail({"no frame of kind ", kinds[k]});
      end
    end
    if (gap_percent == 0 && monitor.valid_cycles != count * FftWords) begin
      fail($sformatf("%0d output words for %0d frames", monitor.valid_cycles, count));
    end
  endtask

  // peaks either side of a power of two must give exponents one apart
  task automatic test_power_of_two();
    int peaks[8] = '{16383, 16384, 8191, 8192, -16384, -16385, -8192, -8193};
    int step[8] = '{1, 0, 2, 1, 1, 0, 2, 1};
    int exponents[8];
    fft_frame frames[8];
    for (int f = 0; f < 8; f++) begin
      frames[f] = stimulus.make(f % 4 >= 2);
      frames[f].kind = $sformatf("peak %0d", peaks[f]);
      stimulus.fill_noise(frames[f], 1000.0);
      frames[f].data[stimulus.random.range(0, FftPoints-1)].re = fft_data_t'(peaks[f]);
      frames[f].sched_fwd = ResetSchedFwd;
      frames[f].sched_inv = ResetSchedInv;
      frames[f].gap = f == 4 ? 37 : 0;
      send(frames[f]);
    end
    for (int f = 0; f < 8; f++) begin
      while (scoreboard.frames <= f) @(negedge clk);
      exponents[f] = int'(scoreboard.last_result.exponent);
      if (clrsb16(peaks[f]) != step[f]) fail($sformatf("bench table wrong for peak %0d", peaks[f]));
    end
    drain(16 * FftLatency);
    for (int f = 0; f < 8; f += 2) begin
      $display("peak %0d exponent %0d, peak %0d exponent %0d", peaks[f], exponents[f], peaks[f+1],
               exponents[f+1]);
      if (exponents[f] - exponents[f+1] != step[f+1] - step[f]) begin
        fail($sformatf("peaks %0d and %0d not told apart", peaks[f], peaks[f+1]));
      end
    end
  endtask

  // a schedule that clips sets the flag, and the next frame's flag is its own
  task automatic test_saturation();
    fft_frame frame;
    bit expect_sat[6] = '{1, 0, 1, 0, 0, 1};
    for (int f = 0; f < 6; f++) begin
      frame = stimulus.make(f % 2 == 1);
      stimulus.fill_noise(frame, 6000.0);
      frame.kind = expect_sat[f] ? "clipping schedule" : "noise schedule";
      frame.sched_fwd = expect_sat[f] ? 11'b000_0000_0000 : ResetSchedFwd;
      frame.sched_inv = expect_sat[f] ? 11'b000_0000_0001 : ResetSchedFwd;
      frame.gap = f == 3 ? 100 : 0;
      send(frame);
    end
    for (int f = 0; f < 6; f++) begin
      while (scoreboard.frames <= f) @(negedge clk);
      if (scoreboard.last_sat != expect_sat[f]) begin
        fail($sformatf(
             "frame %0d: model flag %0d, test meant %0d", f, scoreboard.last_sat, expect_sat[f]));
      end
      if (scoreboard.last_result.sat != expect_sat[f]) begin
        fail($sformatf(
             "frame %0d: flag %0d, expected %0d", f, scoreboard.last_result.sat, expect_sat[f]));
      end
    end
    drain(16 * FftLatency);
  endtask

  // A full-scale impulse with stages 1 and 2 unshifted clips in the stage 2
  // multipliers only, in lanes 0 and 1 for sample 4 and in lanes 2 and 3 for
  // sample 2. Sample 0 meets no general twiddle and stays clean.
  task automatic test_sat_lanes();
    int positions[3] = '{4, 2, 0};
    for (int d = 0; d < 2; d++) begin
      foreach (positions[p]) begin
        fft_frame frame;
        frame = stimulus.make(d == 1);
        stimulus.fill_constant(frame, 0, 0);
        frame.data[positions[p]].re = 16'sd32767;
        frame.data[positions[p]].im = 16'sd32767;
        frame.kind = $sformatf("impulse at %0d", positions[p]);
        frame.sched_fwd = 11'b111_1111_1100;
        frame.sched_inv = 11'b111_1111_1100;
        frame.gap = 0;
        send(frame);
      end
    end
    for (int f = 0; f < 2 * 3; f++) begin
      int position;
      bit expect_sat;
      position   = positions[f%3];
      expect_sat = position != 0;
      while (scoreboard.frames <= f) @(negedge clk);
      if (scoreboard.last_sat != expect_sat) begin
        fail($sformatf("impulse at %0d: model flag %0d", position, scoreboard.last_sat));
      end
      if (scoreboard.last_result.sat != expect_sat) begin
        fail($sformatf("impulse at %0d: flag %0d", position, scoreboard.last_result.sat));
      end
    end
    drain(16 * FftLatency);
  endtask

  // the first frame after a reset in mid-frame comes out alone and right
  task automatic test_reset();
    int resets;
    if (!$value$plusargs("resets=%d", resets)) resets = 3;
    for (int r = 0; r < resets; r++) begin
      int wait_cycles;
      for (int f = 0; f < 6; f++) begin
        fft_frame frame;
        frame = stimulus.make(stimulus.random.range(0, 1) == 1);
        frame.gap = stimulus.random.range(0, 2) == 0 ? stimulus.random.range(1, 1500) : 0;
        driver.frames.put(frame);
      end
      wait_cycles = stimulus.random.range(FftWords + 1, 5 * FftWords);
      repeat (wait_cycles) @(negedge clk);

      // every other reset lands while only the output is busy, if the gaps allow it
      if (r % 2 == 1) begin
        for (int c = 0; c < 2 * FftLatency && !(!bus.in_valid && bus.out_valid); c++) begin
          @(negedge clk);
        end
      end
      while (!bus.in_valid && !bus.out_valid) @(negedge clk);
      $display("reset %0d with input %s and output %s", r, bus.in_valid ? "busy" : "idle",
               bus.out_valid ? "busy" : "idle");
      @(posedge clk);
      #2;
      bus.rst_n = 1'b0;
      $display("reset %0d asserted in cycle %0d", r, bus.cycle);
      while (driver.frames.num() != 0) begin
        fft_frame dropped;
        void'(driver.frames.try_get(dropped));
      end

      // hold reset across at least one rising edge, because Verilator checks disable iff
      // only at the clock and would fire the engine's input contract assertion
      repeat (stimulus.random.range(2, 5)) @(negedge clk);
      scoreboard.flush();
      monitor.flush();
      expected_frames = scoreboard.frames;
      bus.rst_n = 1'b1;
      $display("reset %0d released in cycle %0d", r, bus.cycle);
      // the engine leaves reset one cycle after its port
      @(negedge clk);
      for (int f = 0; f < 2; f++) begin
        fft_frame frame;
        frame = stimulus.make(stimulus.random.range(0, 1) == 1);
        frame.gap = f == 0 ? stimulus.random.range(0, 3) : 0;
        send(frame);
      end
      drain(8 * FftLatency);
      $display("reset %0d after %0d cycles: %0d frames checked", r, wait_cycles, scoreboard.frames);
    end
  endtask

  // idle gaps around the word and frame counts of the pipeline
  task automatic test_gaps();
    int gaps[] = '{
        0,
        1,
        2,
        3,
        0,
        511,
        512,
        513,
        0,
        1023,
        1024,
        1025,
        1535,
        2047,
        2048,
        2049,
        0,
        0,
        4095,
        4096,
        4097,
        6000,
        1,
        0
    };
    foreach (gaps[g]) begin
      fft_frame frame;
      frame = stimulus.make(g % 2 == 1);
      frame.gap = gaps[g];
      send(frame);
    end
    drain(64 * FftLatency);
  endtask

  // exponent limits and the corners of the -j rotation
  task automatic test_extremes();
    fft_frame frame;
    int exponents[$];
    int expected[$];

    // all zero and all -1 with no shift give -15
    for (int f = 0; f < 4; f++) begin
      frame = stimulus.make(f % 2 == 1);
      stimulus.fill_constant(frame, f < 2 ? 0 : -1, f < 2 ? 0 : -1);
      frame.sched_fwd = '0;
      frame.sched_inv = '0;
      send(frame);
      expected.push_back(-15);
    end

    // full scale with every stage shifted gives 11
    for (int f = 0; f < 2; f++) begin
      frame = stimulus.make(f % 2 == 1);
      stimulus.fill_tone(frame, 32767.0, 5.0, 0.0);
      frame.sched_fwd = ToneSched;
      frame.sched_inv = ToneSched;
      send(frame);
      expected.push_back(11);
    end

    // -32768 on every component reaches the negation of the rotations
    for (int f = 0; f < 4; f++) begin
      frame = stimulus.make(f % 2 == 1);
      stimulus.fill_constant(frame, 0, 0);
      for (int n = 0; n < FftPoints; n += 1 + f) begin
        frame.data[n].re = -16'sd32768;
        frame.data[n].im = -16'sd32768;
      end
      frame.sched_fwd = f < 2 ? ToneSched : '0;
      frame.sched_inv = f < 2 ? ToneSched : '0;
      send(frame);
      expected.push_back(f < 2 ? 11 : 0);
    end

    // only 0 and -1 normalize by 15, and a single 1 among them by 14
    for (int f = 0; f < 2; f++) begin
      frame = stimulus.make(1'b0);
      for (int n = 0; n < FftPoints; n++) begin
        frame.data[n].re = -fft_data_t'(stimulus.random.range(0, 1));
        frame.data[n].im = -fft_data_t'(stimulus.random.range(0, 1));
      end
      if (f == 1) frame.data[stimulus.random.range(0, FftPoints-1)].im = 16'sd1;
      send(frame);
      expected.push_back($countones(ResetSchedFwd) - 15 + f);
    end

    foreach (expected[f]) begin
      while (scoreboard.frames <= f) @(negedge clk);
      exponents.push_back(int'(scoreboard.last_result.exponent));
      if (exponents[f] != expected[f]) begin
        fail($sformatf("frame %0d exponent %0d, expected %0d", f, exponents[f], expected[f]));
      end
    end
    drain(16 * FftLatency);
  endtask

  // case frames against the double-precision spectra
  task automatic test_evm();
    string name;
    fft_case cases[$];
    fft_sched_t sched_fwd;
    fft_sched_t sched_inv;
    real error[2][3];
    real power[2][3];
    int levels[3] = '{0, -12, -24};
    bit present[2];
    if (!$value$plusargs("class=%s", name)) name = "noise";
    sched_fwd = ResetSchedFwd;
    sched_inv = ResetSchedInv;
    if (name == "tone_on" || name == "tone_off") begin
      sched_fwd = ToneSched;
      sched_inv = ToneSched;
    end

    // the inverse reset schedule leaves stage 1 unshifted, which clips full-crest noise
    if (name == "noise") sched_inv = ResetSchedFwd;
    void'($value$plusargs("fwd_sched=%b", sched_fwd));
    void'($value$plusargs("inv_sched=%b", sched_inv));
    for (int d = 0; d < 2; d++) begin
      string path;
      int count;
      path  = {case_dir, "/fft_", name, d == 1 ? "_inv.txt" : "_fwd.txt"};
      count = read_cases(path, d == 1, cases);
      if (count > 0) present[d] = 1'b1;
      if (count == 0 || (count < 0 && !(name == "product" && d == 0))) fail({"cannot read ", path});
    end
    if (cases.size() == 0) return;
    foreach (cases[c]) begin
      fft_frame frame;
      frame = copy_case(cases[c], sched_fwd, sched_inv);
      frame.gap = c % 3 == 2 ? 5 : 0;
      send(frame);
    end
    foreach (cases[c]) begin
      int level_index;
      while (scoreboard.frames <= c) @(negedge clk);
      level_index = cases[c].level == 0 ? 0 : (cases[c].level == -12 ? 1 : 2);
      if (scoreboard.last_frame.meta.tag != FftTagW'(cases[c].level)) fail("frames out of order");
      error_energy(scoreboard.last_result.outputs, int'(scoreboard.last_result.exponent),
                   cases[c].reference, error[cases[c].inverse][level_index],
                   power[cases[c].inverse][level_index]);
    end
    drain(16 * FftLatency);
    $display("class %s, schedules fwd %b inv %b", name, sched_fwd, sched_inv);
    $display("direction  level    EVM");
    for (int d = 0; d < 2; d++) begin
      if (!present[d]) continue;
      for (int l = 0; l < 3; l++) begin
        real evm;
        evm = evm_db(error[d][l], power[d][l]);
        $display("%-9s %4d dB  %6.2f dB", d == 1 ? "inverse" : "forward", levels[l], evm);
        if (evm > EvmBoundDb) begin
          fail($sformatf("%s EVM %.2f dB at %0d dB above %.0f dB", name, evm, levels[l], EvmBoundDb
               ));
        end
      end
    end
  endtask

  // off-bin tones in both directions, every frame held to the bound
  task automatic test_tones();
    string path;
    fft_case cases[$];
    real worst[2][3];
    real mean[2][3];
    int count[2][3];
    int levels[3] = '{0, -12, -24};
    string name;
    if (!$value$plusargs("tones=%s", name)) name = "fft_tone_spread.txt";
    path = {case_dir, "/", name};
    if (read_cases(path, 1'b0, cases) <= 0) begin
      fail({"cannot read ", path});
      return;
    end
    foreach (cases[c]) begin
      for (int d = 0; d < 2; d++) begin
        fft_frame frame;
        frame = copy_case(cases[c], ToneSched, ToneSched);
        frame.meta.inverse = d == 1;
        send(frame);
      end
    end
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < 3; l++) worst[d][l] = -1000.0;
    end

    foreach (cases[c]) begin
      for (int d = 0; d < 2; d++) begin
        fft_spectrum_t reference;
        real error;
        real power;
        real evm;
        int l;
        while (scoreboard.frames <= 2 * c + d) @(negedge clk);
        l = cases[c].level == 0 ? 0 : (cases[c].level == -12 ? 1 : 2);
        if (scoreboard.last_frame.meta.tag != FftTagW'(cases[c].level)) fail("frames out of order");

        // the inverse transform is the forward spectrum at bin (2048 - k) mod 2048
        for (int k = 0; k < FftPoints; k++) begin
          reference[k] = cases[c].reference[d == 1 ? (FftPoints - k) % FftPoints : k];
        end
        error = 0.0;
        power = 0.0;
        error_energy(scoreboard.last_result.outputs, int'(scoreboard.last_result.exponent),
                     reference, error, power);
        evm = evm_db(error, power);
        worst[d][l] = evm > worst[d][l] ? evm : worst[d][l];
        mean[d][l] += error / power;
        count[d][l]++;
        if (evm > EvmBoundDb) begin
          fail($sformatf("tone %0d at %0d dB, %s, EVM %.2f dB above %.0f dB", c, cases[c].level,
                         d == 1 ? "inverse" : "forward", evm, EvmBoundDb));
        end
      end
    end
    drain(16 * FftLatency);
    $display("tones of %s, schedule %b", path, ToneSched);
    $display("direction  level  tones   worst     mean");
    for (int d = 0; d < 2; d++) begin
      for (int l = 0; l < 3; l++) begin
        if (count[d][l] == 0) fail($sformatf("no tone at %0d dB", levels[l]));
        else
          $display("%-9s %4d dB  %5d  %6.2f dB  %6.2f dB", d == 1 ? "inverse" : "forward",
                   levels[l], count[d][l], worst[d][l], evm_db(mean[d][l], count[d][l]));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases";
    void'($urandom(seed));
    if (test_name == "schedules") begin
      failures = fft_schedules::run(case_dir, $test$plusargs("tone"));
      finish();
    end

    stimulus = new(seed);
    driver = new(bus, seed + 1000);
    driver.verbose = $test$plusargs("verbose");
    monitor = new(bus);
    scoreboard = new(driver.sent, monitor.results);
    // a falling edge at time zero clears the entry register before the first clock edge
    bus.rst_n = 1'b0;
    bus.cycle = 0;
    driver.idle();
    fork
      driver.run();
      monitor.run();
      scoreboard.run();
    join_none
    repeat (5) @(negedge clk);
    bus.rst_n = 1'b1;
    repeat (3) @(negedge clk);

    case (test_name)
      "random": test_random();
      "pow2": test_power_of_two();
      "saturation": test_saturation();
      "sat_lanes": test_sat_lanes();
      "reset": test_reset();
      "gaps": test_gaps();
      "extremes": test_extremes();
      "evm": test_evm();
      "tones": test_tones();
      default: fail({"unknown test ", test_name});
    endcase
    $display("%0d frames checked against the model", scoreboard.frames);
    if (scoreboard.frames == 0) fail("no frame checked");
    finish();
  end

  initial begin
    longint limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 2_000_000;
    wait (bus.cycle > limit);
    fail($sformatf("watchdog after %0d cycles", limit));
    finish();
  end

endmodule
