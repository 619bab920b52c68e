package tb_fft_pkg;

  import hwk_pkg::*;
  import hwk_model_fft_pkg::*;

  localparam fft_sched_t ResetSchedFwd = FftSchedFwdReset;
  localparam fft_sched_t ResetSchedInv = FftSchedInvReset;
  localparam fft_sched_t ToneSched = 11'b111_1111_1111;
  localparam real EvmBoundDb = -60.0;

  // seeded generator for bulk data
  class fft_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % longint'(high - low + 1));
    endfunction

    function real uniform();
      return (real'(next() >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function real normal();
      return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * Pi * uniform());
    endfunction
  endclass

  function automatic fft_data_t clip16(real value);
    real rounded;
    rounded = $floor(value + 0.5);
    if (rounded > 32767.0) return 16'sd32767;
    if (rounded < -32768.0) return -16'sd32768;
    return fft_data_t'(int'(rounded));
  endfunction

  class fft_frame;
    fft_frame_t data;
    fft_meta_t  meta;
    fft_sched_t sched_fwd;
    fft_sched_t sched_inv;
    int         gap;
    string      kind;
    longint     start_cycle;
  endclass

  class fft_result;
    fft_frame_t outputs;
    fft_meta_t  meta;
    fft_exp_t   exponent;
    logic       sat;
    longint     first_cycle;
  endclass

  // constrained-random frame contents
  class fft_stimulus;
    fft_random random;

    function new(longint unsigned seed);
      random = new(seed);
    endfunction

    function void fill_noise(fft_frame frame, real sigma);
      for (int n = 0; n < FftPoints; n++) begin
        frame.data[n].re = clip16(sigma * random.normal());
        frame.data[n].im = clip16(sigma * random.normal());
      end
    endfunction

    function void fill_tone(fft_frame frame, real amplitude, real bin, real phase);
      for (int n = 0; n < FftPoints; n++) begin
        frame.data[n].re = clip16(amplitude * $cos(2.0 * Pi * bin * n / FftPoints + phase));
        frame.data[n].im = clip16(amplitude * $sin(2.0 * Pi * bin * n / FftPoints + phase));
      end
    endfunction

    function void fill_constant(fft_frame frame, int re, int im);
      for (int n = 0; n < FftPoints; n++) begin
        frame.data[n].re = fft_data_t'(re);
        frame.data[n].im = fft_data_t'(im);
      end
    endfunction

    // a random shape at a random level, from silence to clipping
    function fft_frame make(bit inverse);
      fft_frame frame;
      real level;
      int choice;
      frame = new();
      frame.meta.inverse = inverse;
      frame.meta.tag = FftTagW'(random.next());
      level = 2.0 ** (1.0 + 13.0 * random.uniform());
      choice = random.range(0, 99);
      if (choice < 45) begin
        frame.kind = "noise";
        fill_noise(frame, level);
      end else if (choice < 60) begin
        frame.kind = "tone";
        fill_tone(frame, 2.0 * level, real'(random.range(0, FftPoints - 1)) + random.uniform(),
                  2.0 * Pi * random.uniform());
      end else if (choice < 72) begin
        frame.kind = "full";
        for (int n = 0; n < FftPoints; n++) begin
          frame.data[n] = fft_cplx_t'(random.next());
        end
      end else if (choice < 82) begin
        frame.kind = "sparse";
        fill_constant(frame, 0, 0);
        for (int count = random.range(1, 8); count > 0; count--) begin
          frame.data[random.range(0, FftPoints-1)] = fft_cplx_t'(random.next());
        end
      end else if (choice < 90) begin
        frame.kind = "extreme";
        for (int n = 0; n < FftPoints; n++) begin
          frame.data[n].re = random.range(0, 1) ? -16'sd32768 : 16'sd32767;
          frame.data[n].im = random.range(0, 1) ? -16'sd32768 : 16'sd32767;
        end
      end else if (choice < 94) begin
        frame.kind = "constant";
        fill_constant(frame, random.range(-32768, 32767), random.range(-32768, 32767));
      end else if (choice < 97) begin
        frame.kind = "zero";
        fill_constant(frame, 0, 0);
      end else begin
        frame.kind = "minus_one";
        fill_constant(frame, -1, -1);
      end
      frame.sched_fwd = ResetSchedFwd;
      frame.sched_inv = ResetSchedInv;
      return frame;
    endfunction
  endclass

  // one frame of a case file with its double-precision transform
  class fft_case;
    fft_frame_t    data;
    fft_spectrum_t reference;
    int            level;
    bit            inverse;
    int            group;
  endclass

  function automatic int read_cases(string path, bit inverse, ref fft_case cases[$],
                                    input int group = 0);
    int fd;
    int count;
    int index;
    string line;
    fft_case current;
    logic [31:0] word;
    real re;
    real im;
    int level;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    count = 0;
    index = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      if (line.substr(0, 4) == "frame") begin
        void'($sscanf(line, "frame %d", level));
        current = new();
        current.level = level;
        current.inverse = inverse;
        current.group = group;
        cases.push_back(current);
        count++;
        index = 0;
        continue;
      end
      if ($sscanf(
              line, "%h %f %f", word, re, im
          ) != 3 || current == null || index >= FftPoints) begin
        $fclose(fd);
        return -1;
      end
      current.data[index] = fft_cplx_t'(word);
      current.reference[index].re = re;
      current.reference[index].im = im;
      index++;
    end
    $fclose(fd);
    return count;
  endfunction

  // feeds frames in 512 consecutive cycles, with their idle gaps ahead
  class fft_driver;
    virtual tb_fft_if vif;
    mailbox #(fft_frame) frames;
    mailbox #(fft_frame) sent;
    fft_random random;
    bit junk;
    bit verbose;
    bit busy;
    int aborted;

    function new(virtual tb_fft_if vif, longint unsigned seed);
      this.vif = vif;
      frames = new();
      sent = new();
      random = new(seed);
      junk = 1'b1;
    endfunction

    // schedules, metadata and idle data are don't-care outside word 0 of a frame
    function void idle();
      vif.in_valid = 1'b0;
      if (junk) begin
        vif.in_data   = fft_word_t'({random.next(), random.next()});
        vif.in_meta   = fft_meta_t'(random.next());
        vif.sched_fwd = fft_sched_t'(random.next());
        vif.sched_inv = fft_sched_t'(random.next());
      end
    endfunction

    task run();
      fft_frame frame;
      idle();
      forever begin
        if (frames.num() == 0) begin
          busy = 1'b0;
          @(negedge vif.clk);
          idle();
          continue;
        end
        busy = 1'b1;
        frames.get(frame);
        // a reset during the gap drops the frame, which the test no longer expects
        for (int g = 0; g < frame.gap; g++) begin
          @(negedge vif.clk);
          idle();
          if (!vif.rst_n) break;
        end
        if (!vif.rst_n) begin
          aborted++;
          continue;
        end
        for (int w = 0; w < FftWords; w++) begin
          @(negedge vif.clk);
          idle();
          if (!vif.rst_n) begin
            aborted++;
            break;
          end
          vif.in_valid = 1'b1;
          for (int lane = 0; lane < FftLanes; lane++) begin
            vif.in_data[lane] = frame.data[FftLanes*w+lane];
          end
          if (w == 0) begin
            frame.start_cycle = vif.cycle;
            if (verbose) $display("frame starts in cycle %0d", vif.cycle);
            vif.in_meta   = frame.meta;
            vif.sched_fwd = frame.sched_fwd;
            vif.sched_inv = frame.sched_inv;
            sent.put(frame);
          end
        end
      end
    endtask
  endclass

  // collects output frames and checks that they stay whole
  class fft_monitor;
    virtual tb_fft_if vif;
    mailbox #(fft_result) results;
    fft_result current;
    int words;
    int errors;
    int valid_cycles;

    function new(virtual tb_fft_if vif);
      this.vif = vif;
      results  = new();
    endfunction

    function void error(string message);
      errors++;
      if (errors <= 10) $display("monitor: %s (cycle %0d)", message, vif.cycle);
    endfunction

    function void flush();
      current = null;
      words   = 0;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          flush();
          continue;
        end
        if (current != null && words < FftWords && !vif.out_valid) begin
          error($sformatf("output frame broken after %0d words", words));
          flush();
        end
        if (!vif.out_valid) continue;
        valid_cycles++;
        if (vif.out_first) begin
          if (current != null) error($sformatf("out_first_o after %0d words", words));
          current = new();
          current.meta = vif.out_meta;
          current.exponent = vif.out_exp;
          current.sat = vif.out_sat;
          current.first_cycle = vif.cycle;
          words = 0;
        end else if (current == null) begin
          error("out_valid_o outside a frame");
          continue;
        end
        if (vif.out_meta != current.meta || vif.out_exp != current.exponent || vif.out_sat != current.sat) begin
          error($sformatf("frame fields not held at word %0d", words));
        end
        for (int lane = 0; lane < FftLanes; lane++) begin
          current.outputs[FftLanes*words+lane] = vif.out_data[lane];
        end
        words++;
        if (words == FftWords) begin
          results.put(current);
          current = null;
          words   = 0;
        end
      end
    endtask
  endclass

  // compares every bin, the exponent, the flag and the latency with the model
  class fft_scoreboard;
    mailbox #(fft_frame) sent;
    mailbox #(fft_result) results;
    hwk_model_fft model;
    int frames;
    int errors;
    int saturated;
    int tally[string];
    int latency_min;
    int latency_max;
    fft_frame last_frame;
    fft_result last_result;
    fft_frame_t last_outputs;
    int last_exponent;
    bit last_sat;
    int dump;

    function new(mailbox#(fft_frame) sent, mailbox#(fft_result) results);
      string path;
      this.sent = sent;
      this.results = results;
      model = new();
      if ($value$plusargs("dump=%s", path)) begin
        dump = $fopen(path, "w");
        if (dump == 0) error({"cannot write ", path});
      end
      latency_min = 1 << 30;
      latency_max = -1;
    endfunction

    function void error(string message);
      errors++;
      if (errors <= 20) $display("scoreboard: %s", message);
    endfunction

    function void flush();
      fft_frame frame;
      while (sent.try_get(
          frame
      )) begin
      end
    endfunction

    function void check(fft_frame frame, fft_result result);
      int latency;
      int wrong;
      string label;
      model.transform(frame.data, frame.meta.inverse, frame.sched_fwd, frame.sched_inv,
                      last_outputs, last_exponent, last_sat);

      // engine words for a bit-accurate comparison outside the bench
      if (dump != 0) begin
        $fdisplay(dump, "frame %0d %b %0d %0d", frame.meta.inverse,
                  frame.meta.inverse ? frame.sched_inv : frame.sched_fwd, int'(result.exponent),
                  result.sat);
        foreach (frame.data[n]) $fdisplay(dump, "%h", frame.data[n]);
        foreach (result.outputs[k]) $fdisplay(dump, "%h", result.outputs[k]);
        $fflush(dump);
      end

      last_frame = frame;
      last_result = result;
      label = $sformatf(
          "frame %0d (%s, %s, tag %h)",
          frames,
          frame.kind,
          frame.meta.inverse ? "inverse" : "forward",
          frame.meta.tag
      );
      latency = int'(result.first_cycle - frame.start_cycle);
      latency_min = latency < latency_min ? latency : latency_min;
      latency_max = latency > latency_max ? latency : latency_max;
      if (latency != FftLatency) error($sformatf("%s latency %0d", label, latency));
      if (result.meta != frame.meta) begin
        error($sformatf("%s meta %h, expected %h", label, result.meta, frame.meta));
      end
      if (int'(result.exponent) != last_exponent) begin
        error($sformatf("%s exponent %0d, expected %0d", label, result.exponent, last_exponent));
      end
      if (result.sat != last_sat) begin
        error($sformatf("%s saturation flag %0d, expected %0d", label, result.sat, last_sat));
      end
      wrong = 0;
      for (int k = 0; k < FftPoints; k++) begin
        if (result.outputs[k] != last_outputs[k]) begin
          if (wrong < 4) begin
            error($sformatf(
                  "%s bin %0d is (%0d, %0d), expected (%0d, %0d)",
                  label,
                  k,
                  result.outputs[k].re,
                  result.outputs[k].im,
                  last_outputs[k].re,
                  last_outputs[k].im
                  ));
          end
          wrong++;
        end
      end
      if (wrong > 4) error($sformatf("%s has %0d wrong outputs", label, wrong));
      saturated += int'(last_sat);
      tally[$sformatf(
          "%s %s %s",
          frame.kind,
          frame.meta.inverse?"inverse" : "forward",
          last_sat?"clipped" : "clean"
      )]++;
      frames++;
    endfunction

    // pairs each output frame with the oldest frame sent
    task run();
      fft_result result;
      fft_frame  frame;
      forever begin
        results.get(result);
        if (!sent.try_get(frame)) begin
          error("output frame with no input frame");
          continue;
        end
        check(frame, result);
      end
    endtask
  endclass

  // worst-case EVM of candidate schedules over the classes the acquisition path feeds
  class fft_schedules;

    localparam int MaxGroups = 4;

    typedef struct {
      fft_sched_t sched;
      real        worst;
      real        level_evm[3];
    } score_t;

    // the level columns hold the worse of the classes at that level
    static function real worst_evm(hwk_model_fft model, fft_case cases[$], fft_sched_t sched,
                                   ref real level_evm[3]);
      real error[MaxGroups][3];
      real power[MaxGroups][3];
      bit used[MaxGroups];
      real worst;
      fft_frame_t outputs;
      int exponent;
      bit sat;
      foreach (cases[c]) begin
        int l;
        l = cases[c].level == 0 ? 0 : (cases[c].level == -12 ? 1 : 2);
        model.transform(cases[c].data, cases[c].inverse, sched, sched, outputs, exponent, sat);
        error_energy(outputs, exponent, cases[c].reference, error[cases[c].group][l],
                     power[cases[c].group][l]);
        used[cases[c].group] = 1'b1;
      end
      worst = -1000.0;
      for (int l = 0; l < 3; l++) begin
        level_evm[l] = -1000.0;
        for (int g = 0; g < MaxGroups; g++) begin
          real evm;
          if (!used[g]) continue;
          evm = evm_db(error[g][l], power[g][l]);
          level_evm[l] = evm > level_evm[l] ? evm : level_evm[l];
        end
        worst = level_evm[l] > worst ? level_evm[l] : worst;
      end
      return worst;
    endfunction

    static function int run(string case_dir, bit tone);
      hwk_model_fft model;
      fft_case classes[2][$];
      string files[2][$];
      fft_sched_t reset_sched[2];
      int failures;
      int min_shifts;
      int max_shifts;
      int shown;
      model = new();
      failures = 0;
      reset_sched[0] = tone ? ToneSched : ResetSchedFwd;
      reset_sched[1] = tone ? ToneSched : ResetSchedInv;
      files[0] = '{"fft_noise_fwd.txt", "fft_snap_fwd.txt"};
      files[1] = '{"fft_product_inv.txt"};
      if (tone) begin
        files[0] = '{"fft_tone_on_fwd.txt", "fft_tone_off_fwd.txt"};
        files[1] = '{"fft_tone_on_inv.txt", "fft_tone_off_inv.txt"};
      end
      if (!$value$plusargs("min_shifts=%d", min_shifts)) min_shifts = 0;
      if (!$value$plusargs("max_shifts=%d", max_shifts)) max_shifts = FftStages;
      if (!$value$plusargs("show=%d", shown)) shown = 8;
      for (int d = 0; d < 2; d++) begin
        foreach (files[d][f]) begin
          if (read_cases({case_dir, "/", files[d][f]}, d == 1, classes[d], f) <= 0) begin
            $display("error: cannot read %s/%s", case_dir, files[d][f]);
            return 1;
          end
        end
      end

      for (int d = 0; d < 2; d++) begin
        score_t scores[$];
        score_t best[$];
        real reset_worst;
        int candidates;
        candidates = 0;
        for (int value = 0; value < (1 << FftStages); value++) begin
          score_t score;
          if ($countones(value) < min_shifts || $countones(value) > max_shifts) continue;
          score.sched = fft_sched_t'(value);
          score.worst = worst_evm(model, classes[d], score.sched, score.level_evm);
          scores.push_back(score);
          candidates++;
        end
        best = scores.find with (1'b1);
        best.sort with (item.worst);
        $display("%s schedules, %0d candidates with %0d to %0d shifts, %0d frames",
                 d == 1 ? "inverse" : "forward", candidates, min_shifts, max_shifts,
                 classes[d].size());
        $display("schedule (stage 11..1)  0 dB     -12 dB   -24 dB   worst");
        for (int k = 0; k < shown && k < best.size(); k++) begin
          $display("%b            %7.2f  %7.2f  %7.2f  %7.2f", best[k].sched, best[k].level_evm[0],
                   best[k].level_evm[1], best[k].level_evm[2], best[k].worst);
        end
        foreach (scores[k]) begin
          if (scores[k].sched inside {11'b101_0101_0101, 11'b010_1010_1010, 11'b000_0011_1111,
                                      11'b111_1110_0000, ToneSched}) begin
            $display("%b            %7.2f  %7.2f  %7.2f  %7.2f", scores[k].sched,
                     scores[k].level_evm[0], scores[k].level_evm[1], scores[k].level_evm[2],
                     scores[k].worst);
          end
        end
        $display("best %b at %.2f dB, %s schedule %b", best[0].sched, best[0].worst,
                 tone ? "tone" : "reset", reset_sched[d]);

        // schedules that only move a shift within a pair can tie exactly
        reset_worst = scores[0].worst;
        foreach (scores[k]) begin
          if (scores[k].sched == reset_sched[d]) reset_worst = scores[k].worst;
        end
        if (reset_worst > best[0].worst) begin
          $display("error: the %s schedule is not the best candidate", tone ? "tone" : "reset");
          failures++;
        end
        if (best[0].worst > EvmBoundDb && tone) begin
          $display("no candidate reaches %.0f dB on tones, which the tone EVM run reports",
                   EvmBoundDb);
        end else if (best[0].worst > EvmBoundDb) begin
          $display("error: no candidate reaches %.0f dB", EvmBoundDb);
          failures++;
        end
      end
      return failures;
    endfunction
  endclass

endpackage
