module tb_corr;

  import hwk_pkg::*;
  import hwk_model_pkg::*;

  class tb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed;
    endfunction

    function bit [63:0] next64();
      bit [63:0] z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function bit [31:0] next32();
      bit [63:0] z;
      z = next64();
      return z[63:32];
    endfunction

    function int unsigned below(int unsigned n);
      return (n == 0) ? 0 : next32() % n;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  typedef struct {
    bit                      marker;
    be_entry_kind_e          kind;
    int unsigned             chan;
    generation_t             gen;
    longint unsigned sample;
    acc_t                    acc;
    bit [3:0]                cl_unknown;
    int unsigned             period;
  } exp_entry_t;

  typedef struct {
    int unsigned     chan;
    generation_t     gen;
    longint unsigned block;
    bit              dumped;
    nco_state_t      nco;
    acc_t            acc;
    bit              search;
  } exp_wb_t;

  typedef struct {
    band_e           band;
    longint unsigned block;
  } ring_job_t;

  class tb_chan;
    int unsigned            number;
    band_e                  band;
    hwk_chan_model          model;
    hwk_chan_config         cfg;
    ctl_ctx_t               ctl;
    dyn_ctx_t               dyn;
    generation_t            gen;
    bit                     on;
    bit                     need_install;
    bit                     wb_outstanding;
    longint unsigned        session_end;
    longint unsigned        hold_until;
    longint unsigned        step_block;
    bit                     step_open;
    longint unsigned        take_clear;
    bit                     take_rollover;
    bit                     take_verify;
    bit                     take_switch;
    int                     take_checked_period;

    // independent phase accounting
    bit              [63:0] sum_phase;
    int unsigned            sum_rho;
    longint unsigned        sum_code;

    function new(int unsigned chan);
      number = chan;
      band = (chan < NumL1Channels) ? BandL1 : BandL2;
      model = new(chan);
      gen = '0;
      on = 1;
      need_install = 1;
    endfunction
  endclass

  // clock and reset
  logic clk;
  logic rst_n = 1'b1;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  lfsr_state_t              lfsr_poly;
  lfsr_state_t [LfsrW-1:0] jump_rows;
  logic        visit_valid;
  logic        visit_ready;
  visit_t      visit;
  logic        ring_req_valid;
  logic        ring_req_ready;
  ring_req_t   ring_req;
  logic        ring_valid;
  sample_duo_t ring_data;
  logic        wb_valid;
  logic        wb_ready;
  writeback_t  wb;
  logic        be_valid;
  logic        be_ready;
  be_entry_t   be_entry;
  acc_t        be_acc;
  logic        latch_valid;
  latch_t      latch;

  hwk_corr_top dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .lfsr_poly_i     (lfsr_poly),
      .jump_row_i      (jump_rows),
      .visit_valid_i   (visit_valid),
      .visit_ready_o   (visit_ready),
      .visit_i         (visit),
      .ring_req_valid_o(ring_req_valid),
      .ring_req_ready_i(ring_req_ready),
      .ring_req_o      (ring_req),
      .ring_valid_i    (ring_valid),
      .ring_data_i     (ring_data),
      .wb_valid_o      (wb_valid),
      .wb_ready_i      (wb_ready),
      .wb_o            (wb),
      .be_valid_o      (be_valid),
      .be_ready_i      (be_ready),
      .be_entry_o      (be_entry),
      .be_acc_o        (be_acc),
      .latch_valid_o   (latch_valid),
      .latch_o         (latch)
  );

  // the code generator's jump unit, driven as the host would use it to reach a CL period
  logic          jump_req_valid;
  logic          jump_req_ready;
  lfsr_state_t   jump_req_state;
  logic          jump_result_valid;
  lfsr_state_t   jump_result;

  hwk_code_jump u_host_jump (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .jump_row_i    (jump_rows),
      .req_valid_i   (jump_req_valid),
      .req_ready_o   (jump_req_ready),
      .req_state_i   (jump_req_state),
      .req_count_i   (period_count_t'(1)),
      .result_valid_o(jump_result_valid),
      .result_state_o(jump_result)
  );

  // S_p for every CL period p and every CL reset state the bench stages, checked against the
  // model's own generator
  task automatic jump_cl_periods();
    bit [26:0] reset_state;
    bit [26:0] state;
    hwk_lfsr_table table_entry;
    for (int k = 0; k < 3; k++) begin
      reset_state = 27'(5 + k * 27'o7654321);
      table_entry = hwk_lfsr_table::get(reset_state, lfsr_poly, ClLength);
      state = reset_state;
      jumped[{7'd0, reset_state}] = state;
      for (int p = 1; p < CmPeriodsPerCl; p++) begin
        @(negedge clk);
        jump_req_valid = 1'b1;
        jump_req_state = state;
        @(negedge clk);
        jump_req_valid = 1'b0;
        while (!jump_result_valid) @(negedge clk);
        state = jump_result;
        jumped[{7'(p), reset_state}] = state;
        if (state != table_entry.states[CmLength*p])
          fail($sformatf("jump unit gives %h for CL period %0d, the model %h", state, p,
                         table_entry.states[CmLength*p]));
      end
    end
  endtask

  // run settings
  tb_rng                  rng;
  tb_rng                  bp_rng;
  int unsigned            seed;
  int unsigned            rounds;
  int unsigned            num_chans;
  int unsigned            band_sel;
  int unsigned            fast_code;
  int unsigned            be_busy;
  int unsigned            be_hold;
  int unsigned            be_hold_period;
  bit                     epoch_all;
  int unsigned            wb_busy;
  int unsigned            ring_gap;
  int unsigned            visit_gap;
  int unsigned            max_errors;
  int unsigned            require_cover;
  int unsigned            session_max;
  longint unsigned        first_block;
  bit              [63:0] sample_seed;

  tb_chan                 chans                            [NumChannels];
  int unsigned            active_list                      [          $];
  visit_t                 visit_queue                      [          $];
  exp_entry_t             exp_be                           [          $];
  latch_t                 exp_latch                        [          2]      [$];
  exp_wb_t                exp_wb                           [          $];
  ring_job_t              exp_ring                         [          $];
  ring_job_t              ring_pending                     [          $];
  int                     wanted_epoch                     [longint unsigned];
  int unsigned            errors;
  longint unsigned        cycle;
  longint unsigned        last_progress;
  bit                     generator_done;
  longint unsigned        first_visit_cycle;
  longint unsigned        last_visit_cycle;
  longint unsigned        visits_taken;
  int unsigned            max_visit_cycles;
  int unsigned            resets;
  int unsigned            trace;
  int unsigned            l2_mode;
  int unsigned            any_offset;
  int unsigned            strict_reset;
  int unsigned            snap_all;
  int unsigned            reset_count;

  // coverage counters
  int unsigned            dumps_at_offset                  [        256];
  int unsigned            cover_dump_epoch_same;
  int unsigned            cover_bit_edge_epoch_block_start;
  int unsigned            cover_double_wrap;
  int unsigned            cover_pending_update;
  int unsigned            cover_steps;
  int unsigned            cover_cl_loads;
  int unsigned            cover_zero_cross;
  int unsigned            cover_snap;
  int unsigned            cover_latches;
  int unsigned            cover_dumps;
  int unsigned            cover_ambiguous;
  int unsigned            cover_start_on_wrap;
  int unsigned            cover_cl_rollover;

  // directed L2 starts: prompt on composite chips 0 to 2, takeover loads, CL rollover
  int unsigned            near_wrap;
  int unsigned            take;
  int unsigned            rollover;
  int unsigned            directed_starts;
  int unsigned            cover_restart                    [          3]      [2];
  int unsigned            cover_takes;
  int unsigned            cover_take_into_zero;
  int unsigned            cover_rollover_fresh;
  int unsigned            cover_rollover_take;
  int unsigned            cover_rollover_after_take;
  int unsigned            cover_take_verify;
  int unsigned            cover_adjust;
  int unsigned            cover_adjust_behind                [          3];
  bit              [26:0] jumped                           [bit [33:0]];

  function automatic void fail(string reason);
    errors++;
    $display("[%0d] ERROR %s", cycle, reason);
    if (errors >= max_errors) begin
      $display("TEST FAILED %s", reason);
      $fatal(1, "tb_corr: %0d errors", errors);
    end
  endfunction

  // samples are a hash of band and index, so the ring and the model agree without storage
  function automatic sample_t sample_at(band_e band, longint unsigned index);
    bit [63:0] z;
    bit [63:0] block_kind;
    sample_t value;
    block_kind = mix(sample_seed ^ ((index >> 8) << 1 | 64'(band)) ^ 64'h5555);
    z = mix(sample_seed ^ (index << 1 | 64'(band)) ^ 64'hc3a5_c85c_97cb_3127);
    case (block_kind[2:0])
      3'd0: begin
        value.i = z[0] ? 4'sd7 : -4'sd8;
        value.q = z[1] ? 4'sd7 : -4'sd8;
      end
      3'd1: begin
        value.i = 4'sd7;
        value.q = -4'sd8;
      end
      default: begin
        value.i = sample_code_t'(z[3:0]);
        value.q = sample_code_t'(z[7:4]);
      end
    endcase
    return value;
  endfunction

  function automatic bit [63:0] mix(bit [63:0] value);
    bit [63:0] z;
    z = value + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  // jump matrix for one CM period as the host loads it, row r gives bit r of the jumped state
  function automatic void build_jump_rows(bit [26:0] poly);
    bit [26:0] column;
    for (int j = 0; j < LfsrW; j++) begin
      column = 27'(1) << j;
      repeat (CmLength) column = lfsr_next(column, poly);
      for (int r = 0; r < LfsrW; r++) jump_rows[r][j] = column[r];
    end
  endfunction

  function automatic carr_rate_t random_doppler();
    case (rng.below(
        4
    ))
      0: return carr_rate_t'(rng.below(64)) - 32;
      1: return carr_rate_t'(rng.below(2000)) - 1000;
      default: return carr_rate_t'(rng.below(1 << 23)) - (1 << 22);
    endcase
  endfunction

  function automatic nco_rates_t random_rates(tb_chan ch, chan_mode_e mode);
    nco_rates_t rates;
    int unsigned lengths[6] = '{1, 2, 4, 5, 10, 20};
    carr_rate_t l1_rate;
    carr_rate_t l1_if_rate;
    rates = '0;
    case (rng.below(
        4
    ))
      0: rates.carr_rate = random_doppler();
      default: rates.carr_rate = carr_rate_t'(rng.next32());
    endcase
    if (fast_code != 0 && mode != ModeCa) rates.code_rate = 32'h2000_0000 - rng.below(1 << 24);
    else rates.code_rate = 32'h1000_0000 + rng.below(1 << 21) - (1 << 20);
    rates.int_len = (mode == ModeCa) ? int_len_t'(lengths[rng.below(6)]) : int_len_t'(1);
    if (mode != ModeCa && rng.chance(60)) begin
      l1_if_rate = carr_rate_t'(rng.next32());
      l1_rate = l1_if_rate + random_doppler();
      rates.aid_en = 1'b1;
      aid_terms(l1_rate, l1_if_rate, rates.aid_q, rates.aid_r);
      if (rng.chance(25)) begin
        rates.aid_r = aid_rem_t'(76 - rng.below(3));
      end
    end
    return rates;
  endfunction

  function automatic nco_rates_t changed_rates(tb_chan ch, nco_rates_t old);
    nco_rates_t  rates;
    int unsigned lengths [6] = '{1, 2, 4, 5, 10, 20};
    carr_rate_t  doppler;
    rates = old;
    case (rng.below(
        6
    ))
      0: rates.carr_rate = carr_rate_t'(rng.next32());
      1: begin
        rates.carr_rate = -old.carr_rate;
        if ((old.carr_rate < 0) != (rates.carr_rate < 0)) cover_zero_cross++;
      end
      default: rates.carr_rate = old.carr_rate + carr_rate_t'(rng.below(1 << 16)) - (1 << 15);
    endcase
    if (rng.chance(20)) rates.code_rate = old.code_rate + rng.below(1 << 12) - (1 << 11);
    if (rates.code_rate > 32'h2000_0000) rates.code_rate = 32'h2000_0000;
    if (rates.code_rate < 32'h0800_0000) rates.code_rate = 32'h0800_0000;
    if (ch.cfg.mode == ModeCa && rng.chance(15)) rates.int_len = int_len_t'(lengths[rng.below(6)]);
    if (ch.cfg.mode != ModeCa && rng.chance(40)) begin
      if (rng.chance(20)) begin
        rates.aid_en = 1'b0;
        rates.aid_q  = '0;
        rates.aid_r  = '0;
      end else begin
        if (rng.chance(50))
          doppler = (old.aid_q < 0) ? carr_rate_t'(rng.below(200)) : -carr_rate_t'(rng.below(200));
        else doppler = random_doppler();
        rates.aid_en = 1'b1;
        aid_terms(doppler, 0, rates.aid_q, rates.aid_r);
        if (old.aid_en && ((old.aid_q < 0) != (rates.aid_q < 0))) cover_zero_cross++;
        if (rng.chance(20)) rates.aid_r = aid_rem_t'(76 - rng.below(3));
      end
    end
    return rates;
  endfunction

  function automatic int unsigned pick_offset();
    int unsigned special[6] = '{0, 1, 127, 128, 254, 255};
    if (any_offset == 0 && rng.chance(70)) return special[rng.below(6)];
    return rng.below(256);
  endfunction

  // new configuration with the code phase placed so that an epoch lands on a chosen sample
  function automatic void start_session(tb_chan ch, longint unsigned block);
    hwk_chan_config cfg;
    chan_mode_e modes[4] = '{ModeCm, ModeClSearch, ModeClVerify, ModeCl};
    longint unsigned length;
    longint unsigned modulus;
    longint unsigned span;
    longint unsigned target;
    longint unsigned phase;
    longint unsigned distance;
    int unsigned offset;
    int unsigned ahead;
    int unsigned period;
    bit [31:0] rate;
    bit staged_jump;
    bit take_now;
    cl_load_t take_load;
    bit [26:0] state;

    cfg = new;
    cfg.mode = (ch.band == BandL1) ? ModeCa : modes[rng.below(4)];
    if (ch.band == BandL2 && l2_mode != 0) cfg.mode = chan_mode_e'(l2_mode);
    cfg.prn = 1 + rng.below(MaxPrn);
    ch.gen = ch.gen + 1;
    cfg.gen = ch.gen;
    cfg.early_spacing = rng.chance(20) ? 2048 : rng.below(1025);
    cfg.very_early_spacing = rng.chance(20) ? 2048 : rng.below(2049);
    if (rng.chance(10)) cfg.early_spacing = 0;
    cfg.start_block = block;
    cfg.carr_int = rng.next32();
    cfg.carr_frac = rng.next32();
    cfg.rates = random_rates(ch, cfg.mode);
    cfg.cm_reset = 27'(1 + rng.below(3) * 27'o1234567);
    cfg.cl_reset = 27'(5 + rng.below(3) * 27'o7654321);
    cfg.poly = lfsr_poly;

    length = code_length(cfg.mode);
    modulus = period_modulus(cfg.mode);
    span = length * modulus * Two32;
    rate = cfg.rates.code_rate;
    offset = pick_offset();
    ahead = rng.below(3);
    if (ahead == 0 && offset == 0) offset = 1 + rng.below(255);
    distance = longint'(ahead) * BlockSamples + offset;
    if (cfg.mode == ModeCa) period = cfg.rates.int_len * rng.below(20 / cfg.rates.int_len);
    else period = rng.chance(25) ? 0 : rng.below(75);
    if (rng.chance(15)) period = rng.below(modulus);
    if (offset == 0 && rng.chance(50)) period = 0;
    target = longint'(period) * length * Two32 + rng.below(rate);
    phase  = (target + span - (distance * rate) % span) % span;
    if (rng.chance(20)) phase = ((longint'(rng.next32()) << 32) | rng.next32()) % span;
    cfg.code_period = int'(phase / (length * Two32));
    cfg.code_chip   = int'((phase / Two32) % length);
    cfg.code_frac   = phase[31:0];
    if (rng.chance(5)) begin
      cfg.code_chip = 0;
      cfg.code_frac = rng.below(rate);
      cover_start_on_wrap++;
    end
    // directed L2 starts
    staged_jump = 0;
    take_load = '0;
    take_now = 0;
    ch.take_clear = 0;
    ch.take_rollover = 0;
    ch.take_verify = 0;
    ch.take_switch = 0;
    ch.take_checked_period = -1;
    if (ch.band == BandL2 && (near_wrap != 0 || take != 0 || rollover != 0)) begin
      if (l2_mode == 0) cfg.mode = rng.chance(50) ? ModeCm : ModeCl;
      if (take >= 2) cfg.mode = ModeClVerify;
      if (near_wrap != 0) begin
        cfg.code_chip = directed_starts % 3;
        cfg.code_period = ((directed_starts / 3) % 2 == 0) ? 0 : 1 + rng.below(74);
        case (rng.below(3))
          0: cfg.code_frac = rng.below(1 << 26);
          1: cfg.code_frac = rng.below(rate);
          default: cfg.code_frac = rng.next32();
        endcase
        cfg.early_spacing = 256 + rng.below(769);
        cfg.very_early_spacing = rng.chance(70) ? 2048 : 1024 + rng.below(1025);
        cover_restart[cfg.code_chip][cfg.code_period==0]++;
        ch.session_end = block + 1 + rng.below(session_max);
      end else begin
        // an epoch one or two blocks after the start, so every arm starts in the period before
        ahead = 1 + rng.below(2);
        offset = rng.below(256);
        // often late in the block, so that the block after the epoch starts on chips 0 to 2
        if (take >= 3 && rng.chance(50)) offset = 232 + rng.below(24);
        distance = longint'(ahead) * BlockSamples + offset;
        if (rollover != 0) begin
          // 1: start in period 74, 2: takeover into period 74, 3: both in turn
          take_now = (rollover == 2) || (rollover == 3 && (directed_starts % 2) == 1);
          period = take_now ? CmPeriodsPerCl - 1 : 0;
          staged_jump = 1;
        end else if (take >= 2) begin
          // the handover's order: all search arms loaded for one period, the takeover load at
          // the next epoch, mode CL from the block after it
          take_now = 0;
          ch.take_verify = 1;
          period = (take >= 3 && rng.chance(25)) ? 0 : rng.below(CmPeriodsPerCl);
        end else begin
          take_now = 1;
          period = rng.chance(20) ? 0 : rng.below(CmPeriodsPerCl);
        end
        target = longint'(period) * length * Two32 + rng.below(rate);
        phase = (target + span - (distance * rate) % span) % span;
        cfg.code_period = int'(phase / (length * Two32));
        cfg.code_chip = int'((phase / Two32) % length);
        cfg.code_frac = phase[31:0];
        if (take_now) begin
          take_load.period = period_count_t'(period);
          take_load.state[0] = (rollover != 0) ? jumped[{7'(period), cfg.cl_reset}] :
              lfsr_state_t'(1 + rng.below((1 << 27) - 1));
          ch.take_clear = block + ahead + 2;
          cover_takes++;
          if (period == 0) cover_take_into_zero++;
        end
        ch.session_end = block + ahead + 2 + rng.below(session_max);
        if (ch.take_verify) begin
          // through the dump that ends the first period after the takeover
          ch.session_end = block + ahead + 8 + 2 * (longint'(length) * Two32 / rate) / BlockSamples;
        end else if (rollover != 0 && take_now) begin
          // past the next CM epoch, which is the CL rollover
          ch.session_end = block + ahead + 4 + (longint'(length) * Two32 / rate) / BlockSamples;
          ch.take_rollover = 1;
          cover_rollover_take++;
        end else if (rollover != 0) begin
          cover_rollover_fresh++;
        end
      end
      directed_starts++;
    end

    if (!wanted_epoch.exists(block + ahead) && rng.chance(60)) wanted_epoch[block+ahead] = offset;

    ch.cfg = cfg;
    ch.model.install(cfg);
    if (trace)
      $display(
          "[%0d] install chan %0d gen %0d block %0d mode %0d prn %0d spacing %0d/%0d code %0d.%0d.%h rate %h aid %0d q %0d r %0d len %0d",
          cycle,
          ch.number,
          cfg.gen,
          block,
          cfg.mode,
          cfg.prn,
          cfg.early_spacing,
          cfg.very_early_spacing,
          cfg.code_period,
          cfg.code_chip,
          cfg.code_frac,
          cfg.rates.code_rate,
          cfg.rates.aid_en,
          cfg.rates.aid_q,
          cfg.rates.aid_r,
          cfg.rates.int_len
      );
    ch.on = 1;
    if (ch.band != BandL2 || (near_wrap == 0 && take == 0 && rollover == 0))
      ch.session_end = block + 2 + rng.below(session_max);
    ch.hold_until = block;
    ch.step_open = 0;

    // install formats
    ch.ctl = '0;
    ch.ctl.gen = cfg.gen;
    ch.ctl.mode = cfg.mode;
    ch.ctl.prn = 6'(cfg.prn);
    ch.ctl.coef_set = 2'(rng.below(4));
    ch.ctl.early_spacing = spacing_t'(cfg.early_spacing);
    ch.ctl.very_early_spacing = spacing_t'(cfg.very_early_spacing);
    ch.ctl.cur = cfg.rates;
    ch.ctl.cm_reset = cfg.cm_reset;
    ch.ctl.cl_reset = cfg.cl_reset;
    ch.dyn = '0;
    ch.dyn.fresh = 1'b1;
    ch.dyn.nco.carr_int = cfg.carr_int;
    ch.dyn.nco.carr_frac = cfg.carr_frac;
    ch.dyn.nco.code_period = period_count_t'(cfg.code_period);
    ch.dyn.nco.code_chip = chip_count_t'(cfg.code_chip);
    ch.dyn.nco.code_frac = cfg.code_frac;
    ch.dyn.code_gen[53:0] = cfg.staged_code();
    if (staged_jump) begin
      state = jumped[{7'(cfg.code_period), cfg.cl_reset}];
      repeat (cfg.code_chip / 2) state = lfsr_next(state, lfsr_poly);
      ch.dyn.code_gen[53:27] = state;
    end
    if (take_now) begin
      ch.ctl.cl_take = 1'b1;
      ch.ctl.cl_load = take_load;
      ch.model.set_cl_load(take_load);
      ch.model.set_cl_take(1'b1);
      if (trace)
        $display("[%0d] chan %0d takeover load period %0d state %h", cycle, ch.number,
                 take_load.period, take_load.state[0]);
    end
    if (cfg.mode inside {ModeClSearch, ModeClVerify})
      new_cl_load(ch, (cfg.code_period + 1) % CmPeriodsPerCl);
    if (ch.take_verify) begin
      take_load = '0;
      // with take 4 only the VE arm is loaded before the takeover, as in the handover's verify
      take_load.valid = (take == 4) ? 4'h1 : 4'hf;
      take_load.period = period_count_t'((cfg.code_period + 1) % CmPeriodsPerCl);
      foreach (take_load.state[k]) take_load.state[k] = lfsr_state_t'(1 + rng.below((1 << 27) - 1));
      ch.ctl.cl_load = take_load;
      ch.model.set_cl_load(take_load);
    end

    ch.sum_phase = {cfg.carr_int, cfg.carr_frac};
    ch.sum_rho   = 0;
    ch.sum_code  = (longint'(cfg.code_period) * length + cfg.code_chip) * Two32 + cfg.code_frac;
  endfunction

  function automatic void new_cl_load(tb_chan ch, int unsigned period);
    cl_load_t load;
    load.valid = rng.chance(80) ? 4'hf : 4'(rng.below(16));
    if (ch.cfg.mode == ModeClVerify) load.valid = 4'b0001;
    load.period = period_count_t'(period);
    foreach (load.state[k]) load.state[k] = lfsr_state_t'(1 + rng.below((1 << 27) - 1));
    ch.ctl.cl_load = load;
    ch.model.set_cl_load(load);
    if (trace)
      $display(
          "[%0d] chan %0d search load period %0d valid %b", cycle, ch.number, period, load.valid
      );
  endfunction

  // loop updates, steps and loads ahead of a visit
  function automatic void mutate_channel(tb_chan ch, longint unsigned block);
    nco_rates_t newest;
    longint unsigned effective;
    int unsigned modulus;
    bit [31:0] step_carr;
    int unsigned step_period;

    newest = ch.ctl.pend_valid ? ch.ctl.pend : ch.ctl.cur;
    if (ch.hold_until <= block && rng.chance(20)) begin
      effective = block;
      if (rng.chance(30)) begin
        effective = block + 1 + rng.below(3);
        cover_pending_update++;
      end
      ctl_update(ch, effective, changed_rates(ch, newest));
      if (effective > block) ch.hold_until = effective;
    end else if (ch.hold_until > block && rng.chance(10)) begin
      ctl_update(ch, ch.hold_until, changed_rates(ch, newest));
    end

    if ((!ch.step_open || ch.step_block < block) && rng.chance(3)) begin
      modulus = period_modulus(ch.cfg.mode);
      effective = block + rng.below(3);
      step_carr = rng.chance(50) ? 32'h8000_0000 : rng.next32();
      step_period = (rng.chance(50) || ch.cfg.mode != ModeCa) ? 0 : rng.below(modulus);
      ch.model.apply_step(effective, step_carr, step_period);
      ch.ctl.step.valid = 1'b1;
      ch.ctl.step.block = block_tag_t'(effective);
      ch.ctl.step.carr_step = step_carr;
      ch.ctl.step.period_adj = period_count_t'(step_period);
      ch.step_block = effective;
      ch.step_open = 1;
      cover_steps++;
      if (trace)
        $display(
            "[%0d] chan %0d step at block %0d carrier %h period %0d",
            cycle,
            ch.number,
            effective,
            step_carr,
            step_period
        );
    end
  endfunction

  // the back end's write rule for the control context
  function automatic void ctl_update(tb_chan ch, longint unsigned effective, nco_rates_t rates);
    if (ch.ctl.pend_valid && ch.ctl.pend_block != block_tag_t'(effective)) ch.ctl.cur = ch.ctl.pend;
    ch.ctl.pend = rates;
    ch.ctl.pend_block = block_tag_t'(effective);
    ch.ctl.pend_valid = 1'b1;
    ch.model.apply_update(effective, rates);
    if (trace)
      $display(
          "[%0d] chan %0d update at block %0d rate %h code rate %h aid %0d q %0d r %0d len %0d",
          cycle,
          ch.number,
          effective,
          rates.carr_rate,
          rates.code_rate,
          rates.aid_en,
          rates.aid_q,
          rates.aid_r,
          rates.int_len
      );
  endfunction

  function automatic nco_rates_t ctl_rates(ctl_ctx_t ctl, longint unsigned block);
    if (ctl.pend_valid && block_at_or_after(block_tag_t'(block), ctl.pend_block)) return ctl.pend;
    return ctl.cur;
  endfunction

  // carrier and code phases advance by the sum of the increments
  function automatic void account(tb_chan ch, longint unsigned block, nco_rates_t rates);
    longint unsigned length;
    longint unsigned span;
    bit [31:0] rate_eff;
    int unsigned total;
    length = code_length(ch.cfg.mode);
    span   = length * period_modulus(ch.cfg.mode) * Two32;
    if (ch.ctl.step.valid && ch.ctl.step.block == block_tag_t'(block)) begin
      ch.sum_phase = ch.sum_phase + {{32{ch.ctl.step.carr_step[31]}}, ch.ctl.step.carr_step};
      ch.sum_code  = (ch.sum_code + longint'(ch.ctl.step.period_adj) * length * Two32) % span;
    end
    rate_eff = rates.carr_rate;
    if (rates.aid_en) begin
      rate_eff = rate_eff + rates.aid_q;
      total = ch.sum_rho + BlockSamples * rates.aid_r;
      ch.sum_phase = ch.sum_phase + total / AidModulus;
      ch.sum_rho = total % AidModulus;
    end
    ch.sum_phase = ch.sum_phase + BlockSamples * {{32{rate_eff[31]}}, rate_eff};
    ch.sum_code  = (ch.sum_code + BlockSamples * longint'(rates.code_rate)) % span;
  endfunction

  function automatic bit account_matches(tb_chan ch, nco_state_t nco);
    longint unsigned length;
    longint unsigned seen_code;
    length = code_length(ch.cfg.mode);
    seen_code = (longint'(nco.code_period) * length + nco.code_chip) * Two32 + nco.code_frac;
    return {nco.carr_int, nco.carr_frac} == ch.sum_phase &&
        nco.aid_rem == aid_rem_t'(ch.sum_rho) && seen_code == ch.sum_code;
  endfunction

  function automatic void check_account(tb_chan ch, nco_state_t nco);
    if (!account_matches(ch, nco))
      fail($sformatf(
           "chan %0d write-back phase %h rem %0d code %0d.%0d.%h, sums of increments %h rem %0d code %h",
           ch.number,
           {
             nco.carr_int, nco.carr_frac
           },
           nco.aid_rem,
           nco.code_period,
           nco.code_chip,
           nco.code_frac,
           ch.sum_phase,
           ch.sum_rho,
           ch.sum_code
           ));
  endfunction

  function automatic string latch_text(latch_t value);
    return $sformatf(
        "kind %0d chan %0d gen %0d sample %0d carr %h.%h rem %0d code %0d.%0d.%h rate %h code rate %h aid %0d q %0d r %0d len %0d",
        value.kind,
        value.chan,
        value.gen,
        value.sample,
        value.nco.carr_int,
        value.nco.carr_frac,
        value.nco.aid_rem,
        value.nco.code_period,
        value.nco.code_chip,
        value.nco.code_frac,
        value.rates.carr_rate,
        value.rates.code_rate,
        value.rates.aid_en,
        value.rates.aid_q,
        value.rates.aid_r,
        value.rates.int_len
    );
  endfunction

  function automatic string nco_text(nco_state_t nco);
    return $sformatf(
        "carr %h.%h rem %0d code %0d.%0d.%h",
        nco.carr_int,
        nco.carr_frac,
        nco.aid_rem,
        nco.code_period,
        nco.code_chip,
        nco.code_frac
    );
  endfunction

  // one round of visits
  task automatic run_round(longint unsigned block);
    block_events_t events;
    block_events_t chan_events;
    sample_t samples_l1[256];
    sample_t samples_l2[256];
    hwk_block_result result;
    tb_chan ch;
    visit_t v;
    exp_entry_t entry;
    exp_wb_t expect_wb;
    nco_rates_t rates;
    int unsigned round_resets;

    events.epoch_valid  = 0;
    events.epoch_offset = 0;
    events.snap_valid   = 0;
    events.snap_offset  = 0;
    if (wanted_epoch.exists(block) && rng.chance(70)) begin
      events.epoch_valid  = 1;
      events.epoch_offset = wanted_epoch[block];
    end else if (epoch_all || rng.chance(15)) begin
      events.epoch_valid  = 1;
      events.epoch_offset = pick_offset();
    end
    if (rng.chance(8)) begin
      events.snap_valid  = 1;
      events.snap_offset = rng.chance(30) ? events.epoch_offset : pick_offset();
    end
    wanted_epoch.delete(block);

    for (int n = 0; n < BlockSamples; n++) begin
      samples_l1[n] = sample_at(BandL1, block * BlockSamples + n);
      samples_l2[n] = sample_at(BandL2, block * BlockSamples + n);
    end

    round_resets = reset_count;
    foreach (active_list[k]) begin
      ch = chans[active_list[k]];

      // sessions
      if (ch.on && block >= ch.session_end) begin
        if (rng.chance(15)) begin
          ch.on = 0;
          ch.session_end = block + 1 + rng.below(4);
        end else begin
          ch.need_install = 1;
        end
      end else if (!ch.on && block >= ch.session_end) begin
        ch.on = 1;
        ch.need_install = 1;
      end
      if (!ch.on) continue;
      while ((ch.wb_outstanding || !rst_n) && reset_count == round_resets) @(posedge clk);
      if (reset_count != round_resets) break;
      if (ch.need_install) begin
        start_session(ch, block);
        ch.need_install = 0;
      end else begin
        if (ch.take_clear != 0 && block >= ch.take_clear) begin
          ch.ctl.cl_take = 1'b0;
          ch.model.set_cl_take(1'b0);
          ch.take_clear = 0;
        end
        mutate_channel(ch, block);
      end

      // visit and its expected results
      v = '0;
      v.chan = channel_t'(ch.number);
      v.block = block_t'(block);
      v.epoch_valid = events.epoch_valid;
      v.epoch_offset = offset_t'(events.epoch_offset);
      v.snap_valid = events.snap_valid && (snap_all != 0 || ch.band == BandL1);
      v.snap_offset = offset_t'(events.snap_offset);
      v.ctl = ch.ctl;
      v.dyn = ch.dyn;

      result = new;
      chan_events = events;
      chan_events.snap_valid = v.snap_valid;
      if (ch.band == BandL1) ch.model.process_block(block, samples_l1, chan_events, result);
      else ch.model.process_block(block, samples_l2, chan_events, result);
      rates = ctl_rates(ch.ctl, block);
      if (rates != result.rates)
        fail($sformatf(
             "tb: control context rates differ from the model, chan %0d block %0d", ch.number, block
             ));
      account(ch, block, rates);
      cover_ambiguous += result.ambiguous_epochs;
      if (rates.aid_en && rates.aid_r >= 39) cover_double_wrap++;

      foreach (result.entries[i]) begin
        entry.marker = 0;
        entry.kind = result.entries[i].kind;
        entry.chan = ch.number;
        entry.gen = result.entries[i].gen;
        entry.sample = result.entries[i].sample;
        entry.acc = result.entries[i].acc;
        entry.cl_unknown = result.entries[i].cl_unknown;
        entry.period = (entry.kind == EntryDump) ? result.entries[i].code_period : 0;
        exp_be.push_back(entry);
        if (entry.kind == EntryDump) begin
          if (trace)
            $display(
                "[%0d] expect dump chan %0d sample %0d period %0d search mask %b",
                cycle,
                ch.number,
                entry.sample,
                entry.period,
                entry.cl_unknown
            );
          cover_dumps++;
          if (ch.cfg.mode != ModeCa && entry.period == 0) cover_cl_rollover++;
          if (ch.take_rollover && entry.period == 0) cover_rollover_after_take++;
          if (entry.period == ch.take_checked_period) begin
            cover_take_verify++;
            ch.take_checked_period = -1;
          end
          if (ch.take_switch && entry.period == ch.ctl.cl_load.period) begin
            // the dump at the takeover epoch writes mode CL
            ch.ctl.mode = ModeCl;
            ch.cfg.mode = ModeCl;
            ch.model.set_mode(ModeCl);
            ch.take_clear = block + 2;
            ch.take_switch = 0;
            ch.take_checked_period = (entry.period + 1) % CmPeriodsPerCl;
          end
          if (ch.cfg.mode inside {ModeClSearch, ModeClVerify} && entry.cl_unknown != 4'hf)
            cover_cl_loads++;
          dumps_at_offset[entry.sample%256]++;
          if (events.epoch_valid && events.epoch_offset == entry.sample % 256) begin
            cover_dump_epoch_same++;
            if (entry.sample % 256 == 0 && ch.cfg.mode == ModeCa &&
                result.entries[i].code_period == 0)
              cover_bit_edge_epoch_block_start++;
          end
        end
      end
      foreach (result.latches[i]) begin
        exp_latch[result.latches[i].kind].push_back(result.latches[i]);
        cover_latches++;
        if (result.latches[i].kind == LatchSnapshot) cover_snap++;
      end
      expect_wb.chan = ch.number;
      expect_wb.gen = ch.gen;
      expect_wb.block = block;
      expect_wb.dumped = result.dumped;
      expect_wb.nco = result.nco;
      expect_wb.acc = ch.model.acc;
      expect_wb.search = ch.cfg.mode inside {ModeClSearch, ModeClVerify};
      exp_wb.push_back(expect_wb);
      exp_ring.push_back('{band: ch.band, block: block});
      if (!account_matches(ch, result.nco))
        fail(
            $sformatf(
            "tb: model phase disagrees with the increment sum, chan %0d block %0d", ch.number, block
            ));

      // next search load once the pending one has been used
      if (ch.cfg.mode inside {ModeClSearch, ModeClVerify} &&
          ch.ctl.cl_load.period != period_count_t'((result.nco.code_period + 1) % 75)) begin
        if (ch.take_verify) begin
          cl_load_t load;
          int unsigned adjust;
          load = '0;
          adjust = 0;
          if (take >= 3) begin
            // the handover's period adjustment in the block after the epoch, so that the count
            // reaches the load's period at the next epoch; often into period 0
            adjust = 1 + rng.below(CmPeriodsPerCl - 1);
            if (result.nco.code_period != 0 && rng.chance(25))
              adjust = CmPeriodsPerCl - result.nco.code_period;
            ch.model.apply_step(block + 1, 32'd0, adjust);
            ch.ctl.step.valid = 1'b1;
            ch.ctl.step.block = block_tag_t'(block + 1);
            ch.ctl.step.carr_step = 32'd0;
            ch.ctl.step.period_adj = period_count_t'(adjust);
            ch.step_block = block + 1;
            ch.step_open = 1;
            cover_adjust++;
            if (result.nco.code_chip < 3) begin
              if ((result.nco.code_period + adjust) % CmPeriodsPerCl == 0) cover_adjust_behind[0]++;
              else if (result.nco.code_period == 0) cover_adjust_behind[1]++;
              else cover_adjust_behind[2]++;
            end
            if (trace)
              $display("[%0d] chan %0d period adjustment %0d at block %0d, chip %0d", cycle,
                       ch.number, adjust, block + 1, result.nco.code_chip);
          end
          load.period = period_count_t'((result.nco.code_period + adjust + 1) % CmPeriodsPerCl);
          load.state[0] = lfsr_state_t'(1 + rng.below((1 << 27) - 1));
          ch.ctl.cl_take = 1'b1;
          ch.ctl.cl_load = load;
          ch.model.set_cl_load(load);
          ch.model.set_cl_take(1'b1);
          ch.take_verify = 0;
          ch.take_switch = 1;
          cover_takes++;
          if (load.period == 0) cover_take_into_zero++;
          if (trace)
            $display("[%0d] chan %0d takeover load period %0d state %h", cycle, ch.number,
                     load.period, load.state[0]);
        end else begin
          new_cl_load(ch, (result.nco.code_period + 1) % CmPeriodsPerCl);
        end
      end

      ch.wb_outstanding = 1;
      visit_queue.push_back(v);
    end

    // round marker
    if (events.epoch_valid && reset_count == round_resets) begin
      v = '0;
      v.marker = 1'b1;
      v.block = block_t'(block);
      visit_queue.push_back(v);
      entry = '{
          marker: 1,
          kind: EntryMarker,
          chan: 0,
          gen: '0,
          sample : block * BlockSamples,
          acc: '0,
          cl_unknown: '0,
          period: 0
      };
      exp_be.push_back(entry);
    end
  endtask

  // visit driver
  initial begin
    visit_valid = 1'b0;
    visit = '0;
    wait (rst_n === 1'b1);
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        visit_valid <= 1'b0;
        continue;
      end
      if (visit_valid && visit_ready) begin
        visit_valid <= 1'b0;
        last_progress = cycle;
        if (!visit.marker) begin
          if (visits_taken == 0) first_visit_cycle = cycle;
          last_visit_cycle = cycle;
          visits_taken++;
        end
      end else if (visit_valid) begin
        continue;
      end
      if (visit_queue.size() != 0 && !bp_rng.chance(visit_gap)) begin
        visit <= visit_queue.pop_front();
        visit_valid <= 1'b1;
      end
    end
  end

  // sample ring stream
  int unsigned ring_beat;
  bit          ring_active;
  ring_job_t   ring_job;

  always @(posedge clk or negedge rst_n) begin
    sample_duo_t duo;
    ring_job_t   request;
    if (!rst_n) begin
      ring_req_ready <= 1'b0;
      ring_valid <= 1'b0;
      ring_data <= '0;
      ring_active = 0;
      ring_beat   = 0;
    end else begin
      if (ring_req_valid && ring_req_ready) begin
        last_progress = cycle;
        if (exp_ring.size() == 0) begin
          fail("ring request without a visit");
        end else begin
          request = exp_ring.pop_front();
          if (ring_req.band != request.band || ring_req.ring_block != ring_block_t'(request.block))
            fail($sformatf(
                 "ring request band %0d block %0d, expected band %0d block %0d",
                 ring_req.band,
                 ring_req.ring_block,
                 request.band,
                 request.block % RingBlocks
                 ));
          ring_pending.push_back(request);
        end
      end
      if (!ring_active && ring_pending.size() != 0) begin
        ring_job = ring_pending.pop_front();
        ring_active = 1;
        ring_beat = 0;
      end
      ring_valid <= 1'b0;
      ring_data  <= sample_duo_t'(bp_rng.next32());
      if (ring_active && !bp_rng.chance(ring_gap)) begin
        duo.first  = sample_at(ring_job.band, ring_job.block * BlockSamples + 2 * ring_beat);
        duo.second = sample_at(ring_job.band, ring_job.block * BlockSamples + 2 * ring_beat + 1);
        ring_valid <= 1'b1;
        ring_data  <= duo;
        ring_beat++;
        if (ring_beat == VisitBeats) ring_active = 0;
      end
      ring_req_ready <= (ring_pending.size() == 0) && !bp_rng.chance(ring_gap);
    end
  end

  // back-end entries
  always @(posedge clk) begin
    exp_entry_t head;
    block_t block;
    if (rst_n) begin
      be_ready <= !bp_rng.chance(be_busy) &&
          !(be_hold != 0 && (cycle % be_hold_period) < be_hold);
      if (be_valid && be_ready) begin
        last_progress = cycle;
        if ($isunknown(be_entry)) fail("unknown value on be_entry_o");
        if (exp_be.size() == 0) begin
          fail($sformatf(
               "unexpected entry kind %0d chan %0d block %0d offset %0d",
               be_entry.kind,
               be_entry.chan,
               be_entry.block,
               be_entry.offset
               ));
        end else begin
          head  = exp_be.pop_front();
          block = block_t'(head.sample >> OffsetW);
          if (head.marker) begin
            if (be_entry.kind != EntryMarker || be_entry.block != block || be_entry.period != 0)
              fail($sformatf(
                   "entry kind %0d block %0d period %0d, expected marker of block %0d",
                   be_entry.kind,
                   be_entry.block,
                   be_entry.period,
                   block
                   ));
          end else begin
            if (be_entry.kind != head.kind || be_entry.chan != channel_t'(head.chan) ||
                be_entry.gen != head.gen || be_entry.block != block ||
                be_entry.offset != offset_t'(head.sample) ||
                be_entry.period != period_count_t'(head.period))
              fail($sformatf(
                   "entry kind %0d chan %0d gen %0d sample %0d:%0d period %0d, expected kind %0d chan %0d gen %0d sample %0d:%0d period %0d",
                   be_entry.kind,
                   be_entry.chan,
                   be_entry.gen,
                   be_entry.block,
                   be_entry.offset,
                   be_entry.period,
                   head.kind,
                   head.chan,
                   head.gen,
                   block,
                   head.sample % 256,
                   head.period
                   ));
            else if (head.kind == EntryDump) check_acc(head);
          end
        end
      end
    end else begin
      be_ready <= 1'b0;
    end
  end

  function automatic void check_acc(exp_entry_t head);
    int search_arm;
    for (int arm = 0; arm < NumArms; arm++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        search_arm = (arm < ArmPrompt) ? arm : arm - 1;
        if (slot == SlotCl && arm != ArmPrompt && head.cl_unknown[search_arm]) continue;
        if (be_acc[arm][slot] !== head.acc[arm][slot])
          fail($sformatf(
               "dump chan %0d sample %0d arm %0d slot %0d: I %0d Q %0d, expected I %0d Q %0d",
               head.chan,
               head.sample,
               arm,
               slot,
               be_acc[arm][slot].i,
               be_acc[arm][slot].q,
               head.acc[arm][slot].i,
               head.acc[arm][slot].q
               ));
      end
    end
  endfunction

  // the sums carried in the context, every arm and slot that the specification defines
  function automatic void check_wb_acc(exp_wb_t head);
    for (int arm = 0; arm < NumArms; arm++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (head.search && slot == SlotCl && arm != ArmPrompt) continue;
        if (wb.dyn.acc[arm][slot] !== head.acc[arm][slot])
          fail($sformatf(
               "write-back chan %0d block %0d arm %0d slot %0d: I %0d Q %0d, expected I %0d Q %0d",
               head.chan,
               head.block,
               arm,
               slot,
               wb.dyn.acc[arm][slot].i,
               wb.dyn.acc[arm][slot].q,
               head.acc[arm][slot].i,
               head.acc[arm][slot].q
               ));
      end
    end
  endfunction

  // latches
  always @(posedge clk) begin
    latch_t head;
    if (rst_n && latch_valid) begin
      last_progress = cycle;
      if (exp_latch[latch.kind].size() == 0) begin
        fail($sformatf(
             "unexpected latch kind %0d chan %0d sample %0d", latch.kind, latch.chan, latch.sample
             ));
      end else begin
        head = exp_latch[latch.kind].pop_front();
        if (latch !== head)
          fail($sformatf("latch %s, expected %s", latch_text(latch), latch_text(head)));
      end
    end
  end

  // write-backs
  always @(posedge clk) begin
    exp_wb_t head;
    tb_chan  ch;
    if (rst_n) begin
      wb_ready <= !bp_rng.chance(wb_busy);
      if (wb_valid && wb_ready) begin
        last_progress = cycle;
        if (exp_wb.size() == 0) begin
          fail($sformatf("unexpected write-back chan %0d block %0d", wb.chan, wb.block));
        end else begin
          head = exp_wb.pop_front();
          ch   = chans[head.chan];
          if (wb.chan != channel_t'(head.chan) || wb.gen != head.gen ||
              wb.block != block_t'(head.block) || wb.dumped !== head.dumped)
            fail($sformatf(
                 "write-back chan %0d gen %0d block %0d dumped %0d, expected %0d %0d %0d %0d",
                 wb.chan,
                 wb.gen,
                 wb.block,
                 wb.dumped,
                 head.chan,
                 head.gen,
                 head.block,
                 head.dumped
                 ));
          else if (wb.dyn.nco !== head.nco)
            fail($sformatf(
                 "write-back chan %0d block %0d %s, expected %s",
                 head.chan,
                 head.block,
                 nco_text(
                     wb.dyn.nco
                 ),
                 nco_text(
                     head.nco
                 )
                 ));
          if (wb.dyn.fresh !== 1'b0) fail("write-back with fresh set");
          check_wb_acc(head);
          if (ch.gen == head.gen && ch.wb_outstanding) begin
            check_account(ch, wb.dyn.nco);
            ch.dyn = wb.dyn;
          end
          ch.wb_outstanding = 0;
        end
      end
    end else begin
      wb_ready <= 1'b0;
    end
  end

  // core reset in the middle of traffic, every channel starts again afterwards
  initial begin
    wait (rst_n === 1'b1);
    for (int k = 0; k < resets; k++) begin
      repeat (2000 + bp_rng.below(30000)) @(posedge clk);
      if (generator_done) break;
      @(negedge clk);
      rst_n = 1'b0;
      reset_count++;
      visit_queue.delete();
      exp_be.delete();
      exp_latch[0].delete();
      exp_latch[1].delete();
      exp_wb.delete();
      exp_ring.delete();
      ring_pending.delete();
      foreach (active_list[i]) begin
        chans[active_list[i]].need_install   = 1;
        chans[active_list[i]].wb_outstanding = 0;
      end
      repeat (1 + bp_rng.below(20)) @(posedge clk);
      rst_n <= 1'b1;
      last_progress = cycle;
    end
  end

  // handshake rules and known values
  a_be_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   be_valid && !be_ready |=> be_valid && $stable(
      be_entry
  ) && $stable(
      be_acc
  ))
  else fail("be_valid dropped or its payload changed before be_ready");

  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wb_valid && !wb_ready |=> wb_valid && $stable(
      wb
  ))
  else fail("wb_valid dropped or its payload changed before wb_ready");

  a_ring_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ring_req_valid && !ring_req_ready |=> ring_req_valid && $stable(
      ring_req
  ))
  else fail("ring_req_valid dropped or its payload changed before ring_req_ready");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {visit_ready, ring_req_valid, wb_valid, be_valid, latch_valid}
  ))
  else fail("unknown value on a valid or ready output");

  a_latch_known :
  assert property (@(posedge clk) disable iff (!rst_n) latch_valid |-> !$isunknown(latch))
  else fail("unknown value on latch_o");

  a_wb_known :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> !$isunknown(wb.dyn.nco))
  else fail("unknown value on wb_o");

  // nothing is offered or accepted while reset is asserted
  always @(posedge clk) begin
    if (!rst_n && cycle > 2 &&
        ((strict_reset != 0 && visit_ready !== 1'b0) || ring_req_valid !== 1'b0 || wb_valid !== 1'b0 ||
         be_valid !== 1'b0 || latch_valid !== 1'b0))
      fail($sformatf(
           "handshake output high during reset: visit_ready %b ring_req %b wb %b be %b latch %b",
           visit_ready,
           ring_req_valid,
           wb_valid,
           be_valid,
           latch_valid
           ));
  end

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle - last_progress > 40000) begin
      $display("TEST FAILED watchdog: no transfer for 40000 cycles at cycle %0d", cycle);
      $fatal(1, "tb_corr: watchdog");
    end
  end

  function automatic void report_cover();
    int unsigned special[6] = '{0, 1, 127, 128, 254, 255};
    string line;
    line = "";
    foreach (special[k])
    line = {line, $sformatf(" %0d:%0d", special[k], dumps_at_offset[special[k]])};
    $display("cover dumps %0d, at offsets%s", cover_dumps, line);
    $display("cover dump and epoch on one sample %0d, with bit edge at block start %0d",
             cover_dump_epoch_same, cover_bit_edge_epoch_block_start);
    $display("cover latches %0d (snapshot %0d), pending updates %0d, steps %0d", cover_latches,
             cover_snap, cover_pending_update, cover_steps);
    $display("resets under traffic %0d, CL rollovers %0d", reset_count, cover_cl_rollover);
    $display("cover aiding blocks with two wraps per beat %0d, zero crossings %0d, cl loads %0d",
             cover_double_wrap, cover_zero_cross, cover_cl_loads);
    $display("cover starts on a chip wrap %0d, epochs on a block edge with a code rate change %0d",
             cover_start_on_wrap, cover_ambiguous);
    if (near_wrap != 0)
      $display("cover L2 starts on chips 0, 1, 2 in period 0: %0d %0d %0d, in others: %0d %0d %0d",
               cover_restart[0][1], cover_restart[1][1], cover_restart[2][1], cover_restart[0][0],
               cover_restart[1][0], cover_restart[2][0]);
    if (take != 0 || rollover != 0)
      $display(
          "cover takeover loads %0d (into period 0 %0d), dumps checked after a takeover from CL verify %0d, rollover starts %0d, rollover takeovers %0d with %0d rollovers after them",
          cover_takes, cover_take_into_zero, cover_take_verify, cover_rollover_fresh,
          cover_rollover_take, cover_rollover_after_take);
    if (take >= 3)
      $display(
          "cover period adjustments before a takeover %0d, with the prompt on chips 0 to 2 into period 0 %0d, from period 0 %0d, others %0d",
          cover_adjust, cover_adjust_behind[0], cover_adjust_behind[1], cover_adjust_behind[2]);
  endfunction

  // coverage goals of a run, by bit: 1 basic, 2 events on a block start, 4 search loads,
  // 8 a dump at every offset of a block
  function automatic void check_cover();
    int unsigned special[6] = '{0, 1, 127, 128, 254, 255};
    if (require_cover[0]) begin
      foreach (special[k])
      if (dumps_at_offset[special[k]] == 0)
        fail($sformatf("coverage: no dump at offset %0d", special[k]));
      if (cover_dump_epoch_same == 0) fail("coverage: no dump and epoch on one sample");
      if (cover_pending_update == 0 || cover_steps == 0 || cover_zero_cross == 0)
        fail("coverage: no pending update, step or zero crossing");
      if (cover_latches == 0) fail("coverage: no latches");
    end
    if (require_cover[1]) begin
      if (cover_bit_edge_epoch_block_start == 0)
        fail("coverage: no bit edge, dump and epoch on a block start");
      if (cover_snap == 0) fail("coverage: no snapshot latch");
    end
    if (require_cover[3]) begin
      for (int k = 0; k < 256; k++)
      if (dumps_at_offset[k] == 0) fail($sformatf("coverage: no dump at offset %0d", k));
    end
    if (near_wrap != 0) begin
      foreach (cover_restart[k, p])
      if (cover_restart[k][p] == 0)
        fail($sformatf("coverage: no L2 start on chip %0d with period 0 %0d", k, p));
    end
    if (take == 1 && (cover_takes < 10 || cover_take_into_zero == 0))
      fail("coverage: fewer than 10 takeover loads or none into period 0");
    if (take >= 2 && cover_take_verify == 0)
      fail("coverage: no dump checked after a takeover from CL verify");
    if (take >= 3 && (cover_adjust_behind[0] == 0 || cover_adjust_behind[1] == 0 ||
                      cover_adjust_behind[2] == 0))
      fail("coverage: a kind of period adjustment with the prompt on chips 0 to 2 is missing");
    if (take == 4) begin
      int unsigned held;
      held = 0;
      foreach (chans[k]) begin
        if (chans[k] != null && chans[k].model != null) held += chans[k].model.take_held;
      end
      $display("cover search arm samples lagging the takeover epoch %0d", held);
      if (held == 0) fail("coverage: no search arm sample lagged the takeover epoch");
    end
    if (rollover[0] && cover_rollover_fresh == 0) fail("coverage: no start in period 74");
    if (rollover[1] && cover_rollover_after_take == 0)
      fail("coverage: no rollover after a takeover into period 74");
    if (require_cover[2]) begin
      if (cover_cl_loads == 0) fail("coverage: no checked search load");
      if (cover_double_wrap == 0) fail("coverage: no aiding remainder with two wraps per beat");
    end
  endfunction

  // main sequence
  initial begin
    int unsigned pick;
    int unsigned candidates[$];
    longint unsigned block;
    int unsigned model_errors;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 400;
    if (!$value$plusargs("chans=%d", num_chans)) num_chans = 6;
    if (!$value$plusargs("band=%d", band_sel)) band_sel = 0;
    if (!$value$plusargs("fast_code=%d", fast_code)) fast_code = 0;
    if (!$value$plusargs("be_busy=%d", be_busy)) be_busy = 30;
    // the back end refuses every entry for be_hold cycles out of every be_hold_period
    if (!$value$plusargs("be_hold=%d", be_hold)) be_hold = 0;
    if (!$value$plusargs("be_hold_period=%d", be_hold_period)) be_hold_period = 4 * be_hold + 1;
    if (!$value$plusargs("epoch_all=%d", epoch_all)) epoch_all = 0;
    if (!$value$plusargs("wb_busy=%d", wb_busy)) wb_busy = 30;
    if (!$value$plusargs("ring_gap=%d", ring_gap)) ring_gap = 10;
    if (!$value$plusargs("visit_gap=%d", visit_gap)) visit_gap = 20;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 1;
    if (!$value$plusargs("require_cover=%d", require_cover)) require_cover = 0;
    if (!$value$plusargs("session=%d", session_max)) session_max = 90;
    if (!$value$plusargs("max_visit_cycles=%d", max_visit_cycles)) max_visit_cycles = 0;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    if (!$value$plusargs("l2_mode=%d", l2_mode)) l2_mode = 0;
    if (!$value$plusargs("any_offset=%d", any_offset)) any_offset = 0;
    if (!$value$plusargs("strict_reset=%d", strict_reset)) strict_reset = 0;
    if (!$value$plusargs("snap_all=%d", snap_all)) snap_all = 1;
    if (!$value$plusargs("near_wrap=%d", near_wrap)) near_wrap = 0;
    if (!$value$plusargs("take=%d", take)) take = 0;
    if (!$value$plusargs("rollover=%d", rollover)) rollover = 0;
    rng = new(64'(seed) * 64'h1000_0001);
    bp_rng = new(64'(seed) ^ 64'hdead_beef);
    sample_seed = rng.next64();
    $display("tb_corr seed %0d rounds %0d channels %0d band %0d", seed, rounds, num_chans,
             band_sel);

    model_errors = model_self_check();
    if (model_errors != 0) begin
      $display("TEST FAILED model self-check, %0d errors", model_errors);
      $fatal(1, "tb_corr: model self-check");
    end

    // channel set
    for (int c = 0; c < NumChannels; c++) begin
      chans[c] = new(c);
      chans[c].gen = generation_t'(rng.below(256));
      if (band_sel == 0 || (band_sel == 1 && c < 20) || (band_sel == 2 && c >= 20))
        candidates.push_back(c);
    end
    for (int k = candidates.size() - 1; k > 0; k--) begin
      pick = rng.below(k + 1);
      {candidates[k], candidates[pick]} = {candidates[pick], candidates[k]};
    end
    for (int k = 0; k < num_chans && k < candidates.size(); k++)
    active_list.push_back(candidates[k]);
    active_list.sort();

    lfsr_poly = rng.chance(80) ? lfsr_state_t'(GpsPoly) :
        lfsr_state_t'((1 << 26) | rng.below(1 << 26));
    build_jump_rows(lfsr_poly);
    first_block = rng.chance(50) ? 64'h1_0000 * (1 + rng.below(1000)) -
        rng.below(rounds) : (longint'(rng.next32()) << 20 | rng.below(1 << 20));

    jump_req_valid = 1'b0;
    jump_req_state = '0;
    // a falling edge at time zero clears the entry register before the first clock edge
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (rollover != 0) jump_cl_periods();

    for (int r = 0; r < rounds; r++) begin
      block = first_block + r;
      while (visit_queue.size() > 4) @(posedge clk);
      run_round(block);
    end
    generator_done = 1;

    while (visit_queue.size() != 0 || exp_be.size() != 0 || exp_latch[0].size() != 0 ||
           exp_latch[1].size() != 0 || exp_wb.size() != 0)
    @(posedge clk);
    repeat (200) @(posedge clk);

    report_cover();
    check_cover();
    if (visits_taken > 1) begin
      $display("visits %0d, %0.1f cycles per visit", visits_taken,
               real'(last_visit_cycle - first_visit_cycle) / real'(visits_taken - 1));
      if (max_visit_cycles != 0 &&
          (last_visit_cycle - first_visit_cycle) > max_visit_cycles * (visits_taken - 1))
        fail($sformatf("throughput: more than %0d cycles per visit", max_visit_cycles));
    end
    if (errors != 0) begin
      $display("TEST FAILED %0d errors", errors);
      $fatal(1, "tb_corr: errors");
    end
    $display("TEST PASSED seed %0d, %0d cycles", seed, cycle);
    $finish;
  end

endmodule
