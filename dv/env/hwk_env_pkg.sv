package hwk_env_pkg;
  import hwk_pkg::*;
  import hwk_env_regs_pkg::*;
  import hwk_model_code_pkg::ca_state_at;

  localparam logic [31:0] IdValue = 32'h484B_4731;
  localparam logic [26:0] LfsrPolyReset = 27'o0445112474;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // clocks
  localparam int unsigned CorePeriodPs = 1876;
  localparam real TrueSampleRatio = 533.0 / 16.368;
  localparam real SampleRateHz = 16.368e6;
  localparam real ChipRateHz = 1.023e6;
  localparam real IfL1Hz = 4.112e6;
  localparam real IfL2Hz = 4.112e6;
  localparam real L1CyclesPerChip = 1540.0;
  localparam real L2CyclesPerChip = 1200.0;

  // observed traffic, filled by the bound monitors
  typedef struct {
    be_entry_t entry;
    acc_t      acc;
    longint    cycle;
  } dump_obs_t;

  typedef struct {
    latch_t latch;
    longint cycle;
  } latch_obs_t;

  typedef struct {
    writeback_t wb;
    longint     cycle;
  } wb_obs_t;

  typedef struct {
    logic        band;
    logic [6:0]  ring_block;
    logic [7:0]  samples[256];
    longint      written_block;
  } stream_obs_t;

  dump_obs_t   mon_entries[$];
  latch_obs_t  mon_latches[$];
  wb_obs_t     mon_writebacks[$];
  stream_obs_t mon_streams[$];
  bit          mon_keep_streams = 1'b0;
  longint      mon_pair_index[$];
  logic [15:0] mon_pairs[$];
  bit          mon_keep_pairs = 1'b0;
  longint      mon_ring_active_cycles = 0;
  longint      mon_ring_beats = 0;
  longint      mon_core_cycles = 0;
  int          mon_errors = 0;

  function automatic void mon_clear();
    mon_entries.delete();
    mon_latches.delete();
    mon_writebacks.delete();
    mon_streams.delete();
  endfunction

  // seeded generator (splitmix64)
  class hwk_env_rng;
    longint unsigned state;
    bit              have_spare;
    real             spare;

    function new(longint unsigned seed);
      state = seed ^ 64'h5DEE_CE66_D1CE_4E5B;
      have_spare = 1'b0;
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned next32();
      return int'(next64() >> 32);
    endfunction

    function int unsigned below(int unsigned bound);
      return (bound == 0) ? 0 : next32() % bound;
    endfunction

    function int range(int low, int high);
      return low + int'(below(int'(high - low + 1)));
    endfunction

    function real uniform();
      return real'(next64() >> 11) / 9007199254740992.0;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function real gauss();
      real u1;
      real u2;
      real radius;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      do u1 = uniform(); while (u1 <= 0.0);
      u2 = uniform();
      radius = $sqrt(-2.0 * $ln(u1));
      spare = radius * $sin(6.283185307179586 * u2);
      have_spare = 1'b1;
      return radius * $cos(6.283185307179586 * u2);
    endfunction
  endclass

  // code generators of the signal
  class hwk_env_codes;
    // {g2, g1} at chip k of the period
    static function logic [19:0] ca_state(int k);
      return ca_state_at(k);
    endfunction

    static function void ca_chips(int prn, ref bit chips[]);
      bit period[CaLength];
      hwk_model_code_pkg::ca_chips(prn, period);
      chips = new[CaLength];
      foreach (period[k]) chips[k] = period[k];
    endfunction

    static function logic [26:0] lfsr_step(logic [26:0] s, logic [26:0] poly);
      return hwk_model_code_pkg::lfsr_next(s, poly);
    endfunction

    static function logic [26:0] lfsr_advance(logic [26:0] s, logic [26:0] poly, int steps);
      for (int n = 0; n < steps; n++) s = lfsr_step(s, poly);
      return s;
    endfunction

    static function void lfsr_chips(logic [26:0] reset_state, logic [26:0] poly, int length,
                                    ref bit chips[]);
      logic [26:0] s;
      chips = new[length];
      s = reset_state;
      for (int k = 0; k < length; k++) begin
        chips[k] = s[0];
        s = lfsr_step(s, poly);
      end
    endfunction
  endclass

  // one satellite as seen by the front end
  class hwk_env_sat;
    int  prn = 1;
    bit  l2 = 1'b0;
    real code_phase_chips = 0.0;
    real carrier_phase_cycles = 0.0;
    real doppler_hz = 0.0;
    real doppler_rate_hz_s = 0.0;
    real iono_chips = 0.0;
    real iono_rate_chips_s = 0.0;
    real cn0_dbhz = 45.0;
    bit  nav_bits[];
    bit  with_data = 1'b0;
    logic [26:0] cm_reset = 27'd1;
    logic [26:0] cl_reset = 27'd1;
    int          cl_shift = 0;
    longint      cl_off_first = -1;
    longint      cl_off_last = -1;
    bit          cl_off;

    longint fade_start[$];
    longint fade_end[$];
    real    fade_db[$];
    longint step_sample[$];
    real    step_cycles[$];

    bit  chips_ca[];
    bit  chips_cm[];
    bit  chips_cl[];

    function void add_fade(longint first, longint last, real attenuation_db);
      fade_start.push_back(first);
      fade_end.push_back(last);
      fade_db.push_back(attenuation_db);
    endfunction

    function void add_phase_step(longint sample, real cycles);
      step_sample.push_back(sample);
      step_cycles.push_back(cycles);
    endfunction
  endclass

  // front-end sum of satellites and noise, band limited and quantized to odd levels
  class hwk_env_sig_gen;
    hwk_env_rng   rng;
    hwk_env_sat   sats[$];
    real          noise_sigma = 4.0;
    bit           noise_off = 1'b0;
    real          clean_amplitude = 6.0;
    real          ramp_chips = 0.125;
    logic [26:0]  poly = LfsrPolyReset;
    byte unsigned hist_l1[$];
    byte unsigned hist_l2[$];
    bit           keep_history = 1'b1;
    longint       produced = 0;

    function new(longint unsigned seed);
      rng = new(seed);
    endfunction

    function void add(hwk_env_sat sat);
      if (!sat.l2) hwk_env_codes::ca_chips(sat.prn, sat.chips_ca);
      else begin
        hwk_env_codes::lfsr_chips(sat.cm_reset, poly, CmLength, sat.chips_cm);
        hwk_env_codes::lfsr_chips(sat.cl_reset, poly, ClLength, sat.chips_cl);
      end
      sats.push_back(sat);
    endfunction

    function real code_value(hwk_env_sat sat, longint chip);
      longint index;
      if (!sat.l2) begin
        index = chip % CaLength;
        if (index < 0) index += CaLength;
        return sat.chips_ca[index] ? -1.0 : 1.0;
      end
      index = chip % (2 * ClLength);
      if (index < 0) index += 2 * ClLength;
      if (index % 2 == 0) return sat.chips_cm[(index / 2) % CmLength] ? -1.0 : 1.0;
      if (sat.cl_off) return 0.0;
      index = (index / 2 + CmLength * sat.cl_shift) % ClLength;
      return sat.chips_cl[index] ? -1.0 : 1.0;
    endfunction

    // linear ramp across each chip edge, as a band-limited front end would show it
    function real shaped_chip(hwk_env_sat sat, real position);
      longint chip;
      real    frac;
      real    here;
      chip = longint'($floor(position));
      frac = position - real'(chip);
      here = code_value(sat, chip);
      if (frac < ramp_chips) begin
        return here * (0.5 + 0.5 * frac / ramp_chips)
            + code_value(sat, chip - 1) * (0.5 - 0.5 * frac / ramp_chips);
      end
      if (frac > 1.0 - ramp_chips) begin
        return here * (0.5 + 0.5 * (1.0 - frac) / ramp_chips)
            + code_value(sat, chip + 1) * (0.5 - 0.5 * (1.0 - frac) / ramp_chips);
      end
      return here;
    endfunction

    function void satellite(hwk_env_sat sat, longint sample, inout real sum_i, inout real sum_q);
      real t;
      real chips_per_cycle;
      real if_hz;
      real phase;
      real position;
      real amplitude;
      real data;
      longint bit_index;
      t = real'(sample) / SampleRateHz;
      sat.cl_off = sample >= sat.cl_off_first && sample <= sat.cl_off_last;
      chips_per_cycle = 1.0 / (sat.l2 ? L2CyclesPerChip : L1CyclesPerChip);
      if_hz = sat.l2 ? IfL2Hz : IfL1Hz;
      position = sat.code_phase_chips + ChipRateHz * t
          + (sat.doppler_hz * t + 0.5 * sat.doppler_rate_hz_s * t * t) * chips_per_cycle
          - (sat.iono_chips + sat.iono_rate_chips_s * t);
      phase = sat.carrier_phase_cycles + if_hz * t + sat.doppler_hz * t
          + 0.5 * sat.doppler_rate_hz_s * t * t
          + (sat.iono_chips + sat.iono_rate_chips_s * t) / chips_per_cycle;
      foreach (sat.step_sample[k]) if (sample >= sat.step_sample[k]) phase += sat.step_cycles[k];
      phase = phase - $floor(phase);
      if (noise_off) amplitude = clean_amplitude;
      else amplitude = noise_sigma * $sqrt(2.0 * $pow(10.0, sat.cn0_dbhz / 10.0) / SampleRateHz);
      foreach (sat.fade_start[k]) begin
        if (sample >= sat.fade_start[k] && sample <= sat.fade_end[k]) begin
          amplitude = amplitude * $pow(10.0, -sat.fade_db[k] / 20.0);
        end
      end
      data = 1.0;
      if (sat.with_data && sat.nav_bits.size() > 0) begin
        bit_index = longint'($floor(position / real'(sat.l2 ? 2 * CmLength : 20 * CaLength)));
        if (bit_index < 0) bit_index = 0;
        data = sat.nav_bits[bit_index % sat.nav_bits.size()] ? -1.0 : 1.0;
      end
      amplitude = amplitude * data * shaped_chip(sat, position);
      sum_i += amplitude * $cos(6.283185307179586 * phase);
      sum_q += amplitude * $sin(6.283185307179586 * phase);
    endfunction

    static function logic [3:0] quantize(real value);
      int code;
      code = int'($floor(value / 2.0));
      if (code > 7) code = 7;
      if (code < -8) code = -8;
      return 4'(code);
    endfunction

    // next sample pair, {i, q} per band, kept in the history
    function void next_pair(output logic [7:0] l1, output logic [7:0] l2);
      real    sum_i[2];
      real    sum_q[2];
      longint sample;
      sample = produced;
      produced++;
      for (int band = 0; band < 2; band++) begin
        sum_i[band] = noise_off ? 0.0 : noise_sigma * rng.gauss();
        sum_q[band] = noise_off ? 0.0 : noise_sigma * rng.gauss();
      end
      foreach (sats[k]) begin
        satellite(sats[k], sample, sum_i[sats[k].l2], sum_q[sats[k].l2]);
      end
      l1 = {quantize(sum_i[0]), quantize(sum_q[0])};
      l2 = {quantize(sum_i[1]), quantize(sum_q[1])};
      if (keep_history) begin
        hist_l1.push_back(l1);
        hist_l2.push_back(l2);
      end
    endfunction
  endclass

  // staged configuration of one channel
  class hwk_env_chan_cfg;
    int unsigned     chan;
    int unsigned     mode = ModeCa;
    int unsigned     prn = 1;
    int unsigned     int_len = 1;
    int unsigned     coef_set = 0;
    bit              aid_en = 1'b0;
    bit              hold = 1'b1;
    int unsigned     early_spacing = 512;
    int unsigned     very_early_spacing = 1024;
    longint unsigned start_block;
    int              carr_rate;
    int unsigned     carr_frac;
    int unsigned     carr_int;
    int unsigned     code_rate = 32'h1000_0000;
    int unsigned     code_frac;
    int unsigned     code_chip;
    int unsigned     code_period;
    int unsigned     code_a;
    int unsigned     code_b;
    int unsigned     cm_reset;
    int unsigned     cl_reset;
    int              gen;

    function logic [31:0] mode_word();
      return 32'(mode) | (32'(prn) << 8) | (32'(int_len) << 16) | (32'(coef_set) << 24)
          | (32'(aid_en) << 28) | (32'(hold) << 29);
    endfunction

    function int unsigned code_length();
      return (mode == ModeCa) ? CaLength : L2CompositeLength;
    endfunction

    function int unsigned period_modulus();
      return (mode == ModeCa) ? CaPeriodsPerBit : CmPeriodsPerCl;
    endfunction

    // generator state for the staged chip and period
    function void set_code_state(logic [26:0] poly = LfsrPolyReset);
      if (mode == ModeCa) begin
        code_a = 32'(hwk_env_codes::ca_state(int'(code_chip)));
        code_b = 0;
      end else begin
        code_a = 32'(hwk_env_codes::lfsr_advance(cm_reset[26:0], poly, int'(code_chip / 2)));
        code_b = 32'(hwk_env_codes::lfsr_advance(cl_reset[26:0], poly,
                                                 int'(CmLength * code_period + code_chip / 2)));
      end
    endfunction

    function string describe();
      return $sformatf("ch%0d mode %0d prn %0d n %0d B %0d R %0d V %h chip %0d/%0d frac %h",
                       chan, mode, prn, int_len, start_block, carr_rate, code_rate, code_period,
                       code_chip, code_frac);
    endfunction
  endclass

  // closed-form nco state of an open-loop channel, independent of any per-sample model
  class hwk_env_nco_ref;
    static function nco_state_t at(hwk_env_chan_cfg cfg, longint unsigned sample);
      nco_state_t      state;
      longint unsigned count;
      logic [63:0]     phase;
      logic [95:0]     code_total;
      logic [95:0]     chips;
      logic [95:0]     chip_total;
      count = sample - 256 * cfg.start_block;
      phase = {32'(cfg.carr_int), 32'(cfg.carr_frac)} + count * 64'(signed'(cfg.carr_rate));
      state.carr_int = phase[63:32];
      state.carr_frac = phase[31:0];
      state.aid_rem = '0;
      code_total = 96'(cfg.code_frac) + 96'(count) * 96'(cfg.code_rate);
      chips = code_total >> 32;
      state.code_frac = code_total[31:0];
      chip_total = 96'(cfg.code_chip) + chips;
      state.code_chip = 15'(chip_total % 96'(cfg.code_length()));
      state.code_period = 7'((96'(cfg.code_period) + chip_total / 96'(cfg.code_length()))
                             % 96'(cfg.period_modulus()));
      return state;
    endfunction
  endclass

  // second, direct reading of the replica rules for an open-loop C/A channel
  class hwk_env_ca_ref;
    hwk_env_chan_cfg cfg;
    bit              chips[];
    int              cos_table[256];
    int              sin_table[256];
    logic [63:0]     phase;
    logic [31:0]     frac;
    longint          chip_abs;
    int unsigned     chip;
    int unsigned     period;
    bit              wrapped;
    acc_t            acc;

    function new(hwk_env_chan_cfg cfg);
      real angle;
      this.cfg = cfg;
      hwk_env_codes::ca_chips(int'(cfg.prn), chips);
      for (int k = 0; k < 256; k++) begin
        angle = 6.283185307179586 * real'(k) / 256.0;
        cos_table[k] = int'($floor(127.0 * $cos(angle) + 0.5));
        sin_table[k] = int'($floor(127.0 * $sin(angle) + 0.5));
      end
      phase = {32'(cfg.carr_int), 32'(cfg.carr_frac)};
      frac = cfg.code_frac;
      chip = cfg.code_chip;
      chip_abs = longint'(cfg.code_chip);
      period = cfg.code_period;
      wrapped = 1'b0;
      acc = '0;
    endfunction

    static function logic [7:0] reverse8(logic [7:0] value);
      logic [7:0] result;
      for (int k = 0; k < 8; k++) result[k] = value[7-k];
      return result;
    endfunction

    function longint dither(longint m);
      longint g;
      g = m % CaLength;
      if (g < 0) g += CaLength;
      return (2 * longint'(reverse8(8'(g % 256))) - 255) * 524288;
    endfunction

    function int arm_value(longint offset);
      longint phi;
      longint m;
      longint index;
      phi = chip_abs * 64'h1_0000_0000 + longint'(frac) + offset;
      m = (phi >>> 32) + 1;
      while (m * 64'h1_0000_0000 - dither(m) > phi) m--;
      index = m % CaLength;
      if (index < 0) index += CaLength;
      return chips[index] ? -1 : 1;
    endfunction

    // one sample, returns 1 with the dump when the sample starts a new integration
    function bit step(longint unsigned sample, logic [7:0] code, output acc_t dump);
      int     x_i;
      int     x_q;
      int     y_i;
      int     y_q;
      int     table_index;
      longint offsets[NumArms];
      bit     dumped;
      logic [32:0] total;
      dumped = 1'b0;
      dump = '0;
      if (wrapped && period % cfg.int_len == 0) begin
        dump = acc;
        acc = '0;
        dumped = 1'b1;
      end
      x_i = 2 * int'(signed'(code[7:4])) + 1;
      x_q = 2 * int'(signed'(code[3:0])) + 1;
      table_index = int'((phase[31:0] + {8'd0, reverse8(8'(sample)), 16'd0}) >> 24);
      y_i = x_i * cos_table[table_index] + x_q * sin_table[table_index];
      y_q = x_q * cos_table[table_index] - x_i * sin_table[table_index];
      offsets = '{longint'(cfg.very_early_spacing) << 22, longint'(cfg.early_spacing) << 22, 0,
                  -(longint'(cfg.early_spacing) << 22), -(longint'(cfg.very_early_spacing) << 22)};
      for (int arm = 0; arm < NumArms; arm++) begin
        int value;
        value = arm_value(offsets[arm]);
        acc[arm][0].i = acc[arm][0].i + 32'(value * y_i);
        acc[arm][0].q = acc[arm][0].q + 32'(value * y_q);
      end
      phase = phase + 64'(signed'(cfg.carr_rate));
      total = {1'b0, frac} + {1'b0, 32'(cfg.code_rate)};
      frac = total[31:0];
      wrapped = 1'b0;
      if (total[32]) begin
        chip_abs++;
        chip++;
        if (chip == CaLength) begin
          chip = 0;
          period = (period + 1) % CaPeriodsPerBit;
          wrapped = 1'b1;
        end
      end
      return dumped;
    endfunction
  endclass

  // axi4-lite master with random valid and ready timing
  class hwk_env_axil_driver;
    virtual hwk_env_axil_if vif;
    hwk_env_rng             rng;
    int unsigned            max_delay = 3;
    int unsigned            ready_percent = 70;
    semaphore               lock;
    int unsigned            slverr_count;
    int unsigned            timeout_cycles = 5000;
    logic [31:0]            last_data;
    logic [1:0]             last_resp;
    int unsigned            timeouts;
    string                  first_timeout = "";

    function new(virtual hwk_env_axil_if vif, hwk_env_rng rng);
      this.vif = vif;
      this.rng = rng;
      lock = new(1);
    endfunction

    // inputs change on the falling edge and ready is looked at once they have settled
    task automatic idle();
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.arvalid = 1'b0;
      vif.bready = 1'b0;
      vif.rready = 1'b0;
      vif.awprot = 3'b000;
      vif.arprot = 3'b000;
      vif.wstrb = 4'hF;
    endtask

    task automatic settle();
      #1ps;
    endtask

    task automatic send_aw(logic [15:0] addr, int unsigned delay);
      repeat (delay + 1) @(negedge vif.clk);
      vif.awaddr = addr;
      vif.awvalid = 1'b1;
      settle();
      while (!vif.awready) begin
        @(negedge vif.clk);
        settle();
      end
      @(negedge vif.clk);
      vif.awvalid = 1'b0;
      vif.awaddr = 16'(rng.next32());
    endtask

    task automatic send_w(logic [31:0] data, int unsigned delay, logic [3:0] strb = 4'hF);
      repeat (delay + 1) @(negedge vif.clk);
      vif.wdata = data;
      vif.wstrb = strb;
      vif.wvalid = 1'b1;
      settle();
      while (!vif.wready) begin
        @(negedge vif.clk);
        settle();
      end
      @(negedge vif.clk);
      vif.wvalid = 1'b0;
      vif.wdata = rng.next32();
      vif.wstrb = 4'hF;
    endtask

    task automatic send_ar(logic [15:0] addr, int unsigned delay);
      repeat (delay + 1) @(negedge vif.clk);
      vif.araddr = addr;
      vif.arvalid = 1'b1;
      settle();
      while (!vif.arready) begin
        @(negedge vif.clk);
        settle();
      end
      @(negedge vif.clk);
      vif.arvalid = 1'b0;
      vif.araddr = 16'(rng.next32());
    endtask

    task automatic take_b(output logic [1:0] resp);
      bit ready;
      forever begin
        ready = rng.chance(ready_percent);
        vif.bready = ready;
        settle();
        if (ready && vif.bvalid) begin
          resp = vif.bresp;
          break;
        end
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.bready = 1'b0;
    endtask

    task automatic take_r(output logic [31:0] data, output logic [1:0] resp);
      bit ready;
      forever begin
        ready = rng.chance(ready_percent);
        vif.rready = ready;
        settle();
        if (ready && vif.rvalid) begin
          data = vif.rdata;
          resp = vif.rresp;
          break;
        end
        @(negedge vif.clk);
      end
      @(negedge vif.clk);
      vif.rready = 1'b0;
    endtask

    task automatic write(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp,
                         input logic [3:0] strb = 4'hF);
      int unsigned aw_delay;
      int unsigned w_delay;
      bit          done;
      lock.get(1);
      aw_delay = rng.below(max_delay + 1);
      w_delay = rng.below(max_delay + 1);
      done = 1'b0;
      last_resp = 2'bxx;
      fork
        begin
          fork
            send_aw(addr, aw_delay);
            send_w(data, w_delay, strb);
          join
          take_b(last_resp);
          done = 1'b1;
        end
        repeat (timeout_cycles) @(negedge vif.clk);
      join_any
      disable fork;
      if (!done) give_up($sformatf("write of %h to %h", data, addr));
      resp = last_resp;
      if (resp != RespOkay) slverr_count++;
      lock.put(1);
    endtask

    task automatic read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      bit done;
      lock.get(1);
      done = 1'b0;
      last_data = 'x;
      last_resp = 2'bxx;
      fork
        begin
          send_ar(addr, rng.below(max_delay + 1));
          take_r(last_data, last_resp);
          done = 1'b1;
        end
        repeat (timeout_cycles) @(negedge vif.clk);
      join_any
      disable fork;
      if (!done) give_up($sformatf("read of %h", addr));
      data = last_data;
      resp = last_resp;
      lock.put(1);
    endtask

    // a port that never answers is reported once per access and released
    task automatic give_up(string what);
      timeouts++;
      $display("[axil] no answer to the %s within %0d cycles", what, timeout_cycles);
      if (first_timeout == "") first_timeout = what;
      idle();
      @(negedge vif.clk);
    endtask

    // write and read presented on the same edge
    task automatic write_read_same_cycle(logic [15:0] waddr, logic [31:0] wdata,
                                         logic [15:0] raddr, output logic [1:0] wresp,
                                         output logic [31:0] rdata, output logic [1:0] rresp);
      lock.get(1);
      fork
        send_aw(waddr, 0);
        send_w(wdata, 0);
        send_ar(raddr, 0);
      join
      fork
        take_b(wresp);
        take_r(rdata, rresp);
      join
      lock.put(1);
    endtask

    task automatic read_value(logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      read(addr, data, resp);
    endtask

    task automatic stage(hwk_env_chan_cfg cfg, output int unsigned errors);
      logic [1:0] resp;
      errors = 0;
      write(RegStgMode, cfg.mode_word(), resp);
      errors += int'(resp != RespOkay);
      write(RegStgSpacing, 32'(cfg.early_spacing) | (32'(cfg.very_early_spacing) << 16), resp);
      errors += int'(resp != RespOkay);
      write(RegStgStartLo, cfg.start_block[31:0], resp);
      errors += int'(resp != RespOkay);
      write(RegStgStartHi, 32'(cfg.start_block[55:32]), resp);
      errors += int'(resp != RespOkay);
      write(RegStgCarrRate, cfg.carr_rate, resp);
      errors += int'(resp != RespOkay);
      write(RegStgCarrFrac, cfg.carr_frac, resp);
      errors += int'(resp != RespOkay);
      write(RegStgCarrInt, cfg.carr_int, resp);
      errors += int'(resp != RespOkay);
      write(RegStgCodeRate, cfg.code_rate, resp);
      errors += int'(resp != RespOkay);
      write(RegStgCodeFrac, cfg.code_frac, resp);
      errors += int'(resp != RespOkay);
      write(RegStgCodeChip, 32'(cfg.code_chip) | (32'(cfg.code_period) << 16), resp);
      errors += int'(resp != RespOkay);
      write(RegStgCodeA, cfg.code_a, resp);
      errors += int'(resp != RespOkay);
      write(RegStgCodeB, cfg.code_b, resp);
      errors += int'(resp != RespOkay);
      write(RegStgCmReset, cfg.cm_reset, resp);
      errors += int'(resp != RespOkay);
      write(RegStgClReset, cfg.cl_reset, resp);
      errors += int'(resp != RespOkay);
    endtask

    task automatic commit(int unsigned chan, output logic [1:0] resp);
      write(RegStgCommit, 32'(chan), resp);
    endtask

    task automatic chan_status(int unsigned chan, output logic [31:0] status);
      read_value(RegChanStatus + 16'(4 * chan), status);
    endtask

    task automatic read_round(output longint unsigned round);
      logic [31:0] low;
      logic [31:0] high;
      read_value(RegRoundLo, low);
      read_value(RegRoundHi, high);
      round = {high, low};
    endtask

    task automatic read_sample_index(output longint unsigned index);
      logic [31:0] low;
      logic [31:0] high;
      read_value(RegSampleIndexLo, low);
      read_value(RegSampleIndexHi, high);
      index = {high, low};
    endtask

    task automatic program_epochs(longint unsigned start, int unsigned period,
                                  output logic [1:0] resp);
      logic [1:0] step_resp;
      write(RegEpochPeriod, period, step_resp);
      resp = step_resp;
      write(RegEpochStartLo, start[31:0], step_resp);
      if (step_resp != RespOkay) resp = step_resp;
      write(RegEpochStartHi, start[63:32], step_resp);
      if (step_resp != RespOkay) resp = step_resp;
      write(RegEpochCtrl, 32'd1, step_resp);
      if (step_resp != RespOkay) resp = step_resp;
    endtask
  endclass

  // expected and observed traffic of the correlator, compared in order per channel
  class hwk_env_scoreboard;
    dump_obs_t  expected_entries[NumChannels][$];
    dump_obs_t  seen_entries[NumChannels][$];
    latch_t     expected_latches[NumChannels][$];
    latch_t     seen_latches[NumChannels][$];
    writeback_t expected_wbs[NumChannels][$];
    writeback_t seen_wbs[NumChannels][$];
    logic [4:0] entry_masks[NumChannels][$];
    logic [4:0] wb_masks[NumChannels][$];
    int         prompt_cl_differences;
    int         entries_checked;
    int         dumps_checked;
    int         chan_dumps_checked[NumChannels];
    int         latches_checked;
    int         wbs_checked;
    int         errors;
    int         max_reports = 12;
    bit         partial[NumChannels];
    bit         ignore[NumChannels];
    string      first_error = "";

    function void fail(string text);
      if (errors == 0) first_error = text;
      errors++;
      if (errors <= max_reports) $display("[scoreboard] %s", text);
    endfunction

    static function string acc_text(acc_t acc);
      string text;
      text = "";
      for (int arm = 0; arm < NumArms; arm++) begin
        text = {text, $sformatf(" %0d:(%0d,%0d|%0d,%0d)", arm, acc[arm][0].i, acc[arm][0].q,
                                acc[arm][1].i, acc[arm][1].q)};
      end
      return text;
    endfunction

    static function string entry_text(be_entry_t entry);
      return $sformatf("%s ch%0d gen %0d at %0d+%0d period %0d", entry.kind.name(), entry.chan,
                       entry.gen, entry.block, entry.offset, entry.period);
    endfunction

    static function string nco_text(nco_state_t nco);
      return $sformatf("carr %h.%h rem %0d code %0d/%0d/%h", nco.carr_int, nco.carr_frac,
                       nco.aid_rem, nco.code_period, nco.code_chip, nco.code_frac);
    endfunction

    static function string rates_text(nco_rates_t rates);
      return $sformatf("R %0d V %h aid %0d q %0d r %0d n %0d", rates.carr_rate, rates.code_rate,
                       rates.aid_en, rates.aid_q, rates.aid_r, rates.int_len);
    endfunction

    // CL-slot sums of the search arms set in mask bits 3:0 are undefined and not compared. Bit 4
    // marks prompt CL-slot sums that are counted apart in prompt_cl_differences.
    static function acc_t mask_acc(acc_t acc, logic [4:0] mask);
      arm_e arms[4] = '{ArmVeryEarly, ArmEarly, ArmLate, ArmVeryLate};
      foreach (arms[a]) if (mask[a]) acc[arms[a]][SlotCl] = '0;
      if (mask[4]) acc[ArmPrompt][SlotCl] = '0;
      return acc;
    endfunction

    function void count_prompt_cl(string what, acc_t want, acc_t seen, logic [4:0] mask);
      if (!mask[4] || want[ArmPrompt][SlotCl] === seen[ArmPrompt][SlotCl]) return;
      if (prompt_cl_differences == 0) begin
        $display("[scoreboard] %s: prompt CL slot %0d %0d, model %0d %0d", what,
                 seen[ArmPrompt][SlotCl].i, seen[ArmPrompt][SlotCl].q, want[ArmPrompt][SlotCl].i,
                 want[ArmPrompt][SlotCl].q);
      end
      prompt_cl_differences++;
    endfunction

    function void add_entry(be_entry_t entry, acc_t acc, logic [4:0] mask = '0);
      dump_obs_t item;
      item.entry = entry;
      item.acc = (entry.kind == EntryDump) ? acc : '0;
      item.cycle = 0;
      expected_entries[entry.chan].push_back(item);
      entry_masks[entry.chan].push_back(mask);
    endfunction

    function void add_latch(latch_t latch);
      expected_latches[latch.chan].push_back(latch);
    endfunction

    function void add_wb(writeback_t wb, logic [4:0] mask = '0);
      expected_wbs[wb.chan].push_back(wb);
      wb_masks[wb.chan].push_back(mask);
    endfunction

    function void seen_entry(dump_obs_t item);
      if (item.entry.kind == EntryMarker || item.entry.chan >= NumChannels) return;
      if (item.entry.kind != EntryDump) item.acc = '0;
      seen_entries[item.entry.chan].push_back(item);
    endfunction

    function void seen_latch(latch_t latch);
      if (latch.kind != LatchEpoch || latch.chan >= NumChannels) return;
      seen_latches[latch.chan].push_back(latch);
    endfunction

    function void seen_wb(writeback_t wb);
      if (wb.chan >= NumChannels) return;
      seen_wbs[wb.chan].push_back(wb);
    endfunction

    function void compare();
      for (int chan = 0; chan < NumChannels; chan++) begin
        while (expected_entries[chan].size() > 0 && seen_entries[chan].size() > 0) begin
          dump_obs_t want;
          dump_obs_t seen;
          logic [4:0] mask;
          want = expected_entries[chan].pop_front();
          seen = seen_entries[chan].pop_front();
          mask = entry_masks[chan].pop_front();
          count_prompt_cl(entry_text(want.entry), want.acc, seen.acc, mask);
          want.acc = mask_acc(want.acc, mask);
          seen.acc = mask_acc(seen.acc, mask);
          entries_checked++;
          if (want.entry.kind == EntryDump) begin
            dumps_checked++;
            chan_dumps_checked[chan]++;
          end
          if (seen.entry !== want.entry || seen.acc !== want.acc) begin
            fail($sformatf("entry: expected %s%s, seen %s%s", entry_text(want.entry),
                           acc_text(want.acc), entry_text(seen.entry), acc_text(seen.acc)));
          end
        end
        while (expected_latches[chan].size() > 0 && seen_latches[chan].size() > 0) begin
          latch_t want;
          latch_t seen;
          want = expected_latches[chan].pop_front();
          seen = seen_latches[chan].pop_front();
          latches_checked++;
          if (seen !== want) begin
            fail($sformatf("latch ch%0d: expected gen %0d s %0d %s %s, seen gen %0d s %0d %s %s",
                           chan, want.gen, want.sample, nco_text(want.nco),
                           rates_text(want.rates), seen.gen, seen.sample, nco_text(seen.nco),
                           rates_text(seen.rates)));
          end
        end
        while (expected_wbs[chan].size() > 0 && seen_wbs[chan].size() > 0) begin
          writeback_t want;
          writeback_t seen;
          logic [4:0] mask;
          want = expected_wbs[chan].pop_front();
          seen = seen_wbs[chan].pop_front();
          mask = wb_masks[chan].pop_front();
          count_prompt_cl($sformatf("write-back ch%0d block %0d", chan, want.block), want.dyn.acc,
                          seen.dyn.acc, mask);
          want.dyn.acc = mask_acc(want.dyn.acc, mask);
          seen.dyn.acc = mask_acc(seen.dyn.acc, mask);
          wbs_checked++;
          if (seen.gen !== want.gen || seen.block !== want.block || seen.dumped !== want.dumped
              || seen.dyn.nco !== want.dyn.nco || seen.dyn.acc !== want.dyn.acc) begin
            fail($sformatf({"write-back ch%0d: expected gen %0d block %0d dumped %0d %s%s, ",
                            "seen gen %0d block %0d dumped %0d %s%s"}, chan, want.gen,
                           want.block, want.dumped, nco_text(want.dyn.nco),
                           acc_text(want.dyn.acc), seen.gen, seen.block, seen.dumped,
                           nco_text(seen.dyn.nco), acc_text(seen.dyn.acc)));
          end
        end
      end
    endfunction

    // leftovers once both sides have covered blocks below done_block
    function void finish(longint done_block);
      compare();
      for (int chan = 0; chan < NumChannels; chan++) begin
        if (ignore[chan]) continue;
        foreach (expected_wbs[chan][k]) begin
          if (!partial[chan] && longint'(expected_wbs[chan][k].block) < done_block) begin
            fail($sformatf("write-back ch%0d block %0d missing", chan,
                           expected_wbs[chan][k].block));
            break;
          end
        end
        foreach (expected_entries[chan][k]) begin
          if (!partial[chan] && longint'(expected_entries[chan][k].entry.block) < done_block) begin
            fail($sformatf("missing %s", entry_text(expected_entries[chan][k].entry)));
            break;
          end
        end
        foreach (expected_latches[chan][k]) begin
          if (!partial[chan] && longint'(expected_latches[chan][k].sample >> OffsetW) < done_block)
          begin
            fail($sformatf("latch ch%0d sample %0d missing", chan,
                           expected_latches[chan][k].sample));
            break;
          end
        end
        foreach (seen_wbs[chan][k]) begin
          if (longint'(seen_wbs[chan][k].block) < done_block) begin
            fail($sformatf("write-back ch%0d block %0d not expected", chan,
                           seen_wbs[chan][k].block));
            break;
          end
        end
        foreach (seen_entries[chan][k]) begin
          if (longint'(seen_entries[chan][k].entry.block) < done_block) begin
            fail($sformatf("unexpected %s", entry_text(seen_entries[chan][k].entry)));
            break;
          end
        end
      end
    endfunction
  endclass

endpackage
