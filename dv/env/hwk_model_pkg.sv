package hwk_model_pkg;

  import hwk_pkg::*;
  import hwk_model_code_pkg::*;
  export hwk_model_code_pkg::*;

  localparam longint unsigned Two32 = 64'h1_0000_0000;
  localparam int unsigned GpsPoly = 27'o445112474;

  function automatic int unsigned bitrev8(int unsigned value);
    int unsigned result;
    result = 0;
    for (int k = 0; k < 8; k++) begin
      result[7-k] = value[k];
    end
    return result;
  endfunction

  function automatic bit [26:0] lfsr_state_at(bit [26:0] reset_state, bit [26:0] poly,
                                              int unsigned steps);
    bit [26:0] state;
    state = reset_state;
    for (int unsigned k = 0; k < steps; k++) state = lfsr_next(state, poly);
    return state;
  endfunction

  // aiding terms from an L1 rate
  function automatic void aid_terms(carr_rate_t l1_rate, carr_rate_t l1_if_rate,
                                    output carr_rate_t q, output aid_rem_t r);
    longint doppler;
    longint scaled;
    longint quotient;
    doppler  = longint'(l1_rate) - longint'(l1_if_rate);
    scaled   = 60 * doppler;
    quotient = scaled / 77;
    if (scaled - 77 * quotient < 0) quotient = quotient - 1;
    q = carr_rate_t'(quotient);
    r = aid_rem_t'(scaled - 77 * quotient);
  endfunction

  function automatic int unsigned code_length(chan_mode_e mode);
    return (mode == ModeCa) ? CaLength : L2CompositeLength;
  endfunction

  function automatic int unsigned period_modulus(chan_mode_e mode);
    return (mode == ModeCa) ? CaPeriodsPerBit : CmPeriodsPerCl;
  endfunction

  class hwk_carrier_table;
    static bit built;
    static int cos_value[256];
    static int sin_value[256];

    static function void build();
      real angle;
      if (built) return;
      for (int k = 0; k < 256; k++) begin
        angle = 2.0 * 3.141592653589793 * real'(k) / 256.0;
        cos_value[k] = $rtoi($floor(127.0 * $cos(angle) + 0.5));
        sin_value[k] = $rtoi($floor(127.0 * $sin(angle) + 0.5));
      end
      built = 1;
    endfunction
  endclass

  // generator states of one LFSR code, cached per reset state and polynomial
  class hwk_lfsr_table;
    static hwk_lfsr_table cache[bit [63:0]];
    int unsigned states[];

    static function hwk_lfsr_table get(bit [26:0] reset_state, bit [26:0] poly,
                                       int unsigned length);
      bit [63:0] key;
      hwk_lfsr_table table_entry;
      bit [26:0] state;
      key = {9'd0, length == ClLength, poly, reset_state};
      if (cache.exists(key)) return cache[key];
      table_entry = new;
      table_entry.states = new[length];
      state = reset_state;
      for (int unsigned k = 0; k < length; k++) begin
        table_entry.states[k] = state;
        state = lfsr_next(state, poly);
      end
      cache[key] = table_entry;
      return table_entry;
    endfunction

    // states from a loaded state on, not cached
    static function hwk_lfsr_table run(bit [26:0] start, bit [26:0] poly, int unsigned length);
      hwk_lfsr_table table_entry;
      bit [26:0] state;
      table_entry = new;
      table_entry.states = new[length];
      state = start;
      for (int unsigned k = 0; k < length; k++) begin
        table_entry.states[k] = state;
        state = lfsr_next(state, poly);
      end
      return table_entry;
    endfunction
  endclass

  // staged configuration of one commit
  class hwk_chan_config;
    chan_mode_e             mode               = ModeCa;
    int unsigned            prn                = 1;
    generation_t            gen;
    int unsigned            early_spacing      = 512;
    int unsigned            very_early_spacing = 1024;
    longint unsigned        start_block;
    bit              [31:0] carr_int;
    bit              [31:0] carr_frac;
    bit              [31:0] code_frac;
    int unsigned            code_chip;
    int unsigned            code_period;
    nco_rates_t             rates;
    bit              [26:0] cm_reset;
    bit              [26:0] cl_reset;
    bit              [26:0] poly               = GpsPoly;
    bit              [ 1:0] coef_set;
    bit                     hold;

    function bit [53:0] staged_code();
      bit [26:0] state_a;
      bit [26:0] state_b;
      hwk_lfsr_table cm_table;
      hwk_lfsr_table cl_table;
      if (mode == ModeCa) begin
        state_a = 27'(ca_state_at(code_chip));
        state_b = '0;
      end else begin
        cm_table = hwk_lfsr_table::get(cm_reset, poly, CmLength);
        cl_table = hwk_lfsr_table::get(cl_reset, poly, ClLength);
        state_a  = cm_table.states[code_chip/2];
        state_b  = cl_table.states[CmLength*code_period+code_chip/2];
      end
      return {state_b, state_a};
    endfunction
  endclass

  typedef struct {
    logic        epoch_valid;
    int unsigned epoch_offset;
    logic        snap_valid;
    int unsigned snap_offset;
  } block_events_t;

  typedef struct {
    be_entry_kind_e          kind;
    int unsigned             chan;
    generation_t             gen;
    longint unsigned sample;
    acc_t                    acc;
    int unsigned             code_period;
    bit [3:0]                cl_unknown;
    bit                      prompt_cl_free;
  } model_entry_t;

  class hwk_block_result;
    model_entry_t entries          [$];
    latch_t       latches          [$];
    nco_state_t   nco;
    nco_rates_t   rates;
    bit           dumped;
    int unsigned  ambiguous_epochs;
  endclass

  // usage
  //   chan = new(number);  chan.install(cfg) with cfg.start_block = B
  //   chan.apply_update(effective_block, rates) in non-decreasing block order
  //   chan.apply_step(block, carr_step, period_adj) once per dump
  //   chan.set_cl_load(load) whenever the control context changes it
  //   chan.process_block(b, samples, events, result) for b = B, B+1, ...
  // results come in port order: entries (dump before an epoch on one sample),
  // latches, and the nco state at sample 256(b+1)
  class hwk_chan_model;
    int unsigned            chan;
    hwk_chan_config         cfg;
    chan_mode_e             mode;
    generation_t            gen;
    longint unsigned        next_block;
    bit                     active;

    bit              [63:0] phase;
    int unsigned            rho;
    bit              [31:0] code_frac;
    int unsigned            code_chip;
    int unsigned            code_period;
    bit                     epoch_pending;
    acc_t                   acc;

    longint unsigned        update_block  [            $];
    nco_rates_t             update_rates  [            $];

    bit                     step_valid;
    longint unsigned        step_block;
    bit              [31:0] step_carr;
    int unsigned            step_period;

    cl_load_t               cl_load;
    bit                     cl_take;
    bit                     prompt_cl_free;
    bit              [26:0] search_state  [NumSearchArms];
    int unsigned            search_index  [NumSearchArms];
    bit                     search_clean  [NumSearchArms];
    bit              [26:0] old_state     [NumSearchArms];
    int unsigned            old_index     [NumSearchArms];
    bit                     old_clean     [NumSearchArms];

    // takeover load: a CL generator that enters cl_load.period while cl_take is set starts that
    // period from cl_load.state[0], and keeps that sequence until the CL code restarts
    bit                     take_on;
    int unsigned            take_period;
    hwk_lfsr_table          take_table;
    bit                     arm_taken     [NumArms];
    int unsigned            take_held;
    int                     arm_period    [NumArms];

    // The prompt's CL generator after an L2 period adjustment steps on from where it was, so its
    // chips are read at a sequence index instead of from code_period (interface specification,
    // "Accumulation"). held_start is the index of CL chip 0 of the adjusted period and
    // held_prev that of the period before, where a lagging edge can still sit.
    bit                     held_on;
    int unsigned            held_period;
    int unsigned            held_start;
    int unsigned            held_prev;
    hwk_lfsr_table          held_tail;

    bit                     ca_code       [           ];
    hwk_lfsr_table          cm_table;
    hwk_lfsr_table          cl_table;

    function new(int unsigned number);
      chan = number;
      hwk_carrier_table::build();
    endfunction

    function void install(hwk_chan_config config_in);
      int unsigned t1;
      int unsigned t2;
      bit [9:0] g1;
      bit [9:0] g2;
      cfg = config_in;
      mode = cfg.mode;
      gen = cfg.gen;
      next_block = cfg.start_block;
      active = (mode != ModeOff);
      phase = {cfg.carr_int, cfg.carr_frac};
      rho = 0;
      code_frac = cfg.code_frac;
      code_chip = cfg.code_chip;
      code_period = cfg.code_period;
      acc = '0;
      update_block.delete();
      update_rates.delete();
      update_block.push_back(cfg.start_block);
      update_rates.push_back(cfg.rates);
      step_valid = 0;
      cl_load = '0;
      cl_take = 0;
      prompt_cl_free = 0;
      foreach (search_clean[k]) begin
        search_clean[k] = 0;
        old_clean[k] = 0;
        old_state[k] = '0;
        old_index[k] = 0;
        search_state[k] = '0;
        search_index[k] = 0;
      end

      epoch_pending = 0;

      // generators enter periods from the stored position three chips behind the prompt
      take_on = 0;
      take_table = null;
      held_on = 0;
      held_tail = null;
      foreach (arm_taken[k]) begin
        arm_taken[k]  = 0;
        arm_period[k] = (code_chip < 3) ? (code_period + period_modulus(mode) - 1) %
            period_modulus(mode) : code_period;
      end

      if (mode == ModeCa) begin
        ca_tap_pair(cfg.prn, t1, t2);
        ca_code = new[CaLength];
        g1 = GoldAllOnes;
        g2 = GoldAllOnes;
        foreach (ca_code[k]) begin
          ca_code[k] = g1[9] ^ g2[t1-1] ^ g2[t2-1];
          g1 = g1_next(g1);
          g2 = g2_next(g2);
        end
      end else if (mode != ModeOff) begin
        cm_table = hwk_lfsr_table::get(cfg.cm_reset, cfg.poly, CmLength);
        cl_table = hwk_lfsr_table::get(cfg.cl_reset, cfg.poly, ClLength);
      end
    endfunction

    function void apply_update(longint unsigned effective_block, nco_rates_t rates);
      if (update_block.size() != 0 && effective_block < update_block[$])
        $error(
            "model: update of channel %0d for block %0d after block %0d",
            chan,
            effective_block,
            update_block[$]
        );
      update_block.push_back(effective_block);
      update_rates.push_back(rates);
    endfunction

    function void apply_step(longint unsigned block, bit [31:0] carr_step, int unsigned period_adj);
      step_valid  = 1;
      step_block  = block;
      step_carr   = carr_step;
      step_period = period_adj;
    endfunction

    function nco_rates_t newest_rates();
      return update_rates[$];
    endfunction

    function longint unsigned newest_block();
      return update_block[$];
    endfunction

    function void set_cl_load(cl_load_t load);
      cl_load = load;
    endfunction

    // handover writes, in force from the next block
    function void set_mode(chan_mode_e value);
      mode = value;
    endfunction

    // cl_take drives both the generators' takeover load and the handover's bookkeeping
    function void set_cl_take(bit value);
      cl_take = value;
      take_on = value;
    endfunction

    // The handover's period adjustment moves code_period ahead of the prompt's CL generator until
    // the takeover load, so CL-slot prompt sums in between follow the period count here only.
    function bit prompt_cl_free_now();
      return prompt_cl_free;
    endfunction

    // search arms whose CL-slot sums since the last dump are undefined
    function bit [NumSearchArms-1:0] cl_unknown_now();
      bit [NumSearchArms-1:0] unknown;
      unknown = '0;
      if (mode == ModeClSearch || mode == ModeClVerify) begin
        foreach (search_clean[k]) unknown[k] = !search_clean[k];
      end
      return unknown;
    endfunction

    // generators that enter the period take the loaded state in process_block; this keeps the
    // search arms' bookkeeping
    function void take_over(int unsigned period, bit clean_before[NumSearchArms]);
      prompt_cl_free = 0;
      if (mode == ModeClSearch || mode == ModeClVerify) begin
        foreach (search_state[k]) begin
          old_state[k] = search_state[k];
          old_index[k] = search_index[k];
          old_clean[k] = clean_before[k];
          search_state[k] = cl_load.state[0];
          search_index[k] = 0;
          search_clean[k] = 1;
        end
      end
    endfunction

    function nco_rates_t rates_for(longint unsigned block);
      while (update_block.size() > 1 && update_block[1] <= block) begin
        void'(update_block.pop_front());
        void'(update_rates.pop_front());
      end
      for (int k = update_block.size() - 1; k >= 0; k--) begin
        if (update_block[k] <= block) return update_rates[k];
      end
      return update_rates[0];
    endfunction

    function nco_state_t nco_now();
      nco_state_t nco;
      nco.carr_int = phase[63:32];
      nco.carr_frac = phase[31:0];
      nco.aid_rem = aid_rem_t'(rho);
      nco.code_period = period_count_t'(code_period);
      nco.code_chip = chip_count_t'(code_chip);
      nco.code_frac = code_frac;
      return nco;
    endfunction

    function longint code_dither(longint unsigned chip_abs);
      int unsigned g;
      g = int'(chip_abs % code_length(mode));
      if (mode != ModeCa) g = g >> 1;
      return (2 * longint'(bitrev8(g % 256)) - 255) * 64'd524288;
    endfunction

    // arm chip relative to the prompt chip count, by the dithered edge rule
    function int arm_chip(longint offset, longint unsigned base, longint unsigned span);
      longint phi;
      longint first;
      longint unsigned chip_abs;
      phi   = longint'(code_frac) + offset;
      first = phi >>> 32;
      for (longint cand = first + 1; cand >= first - 1; cand--) begin
        chip_abs = longint'(base + span + cand) % span;
        if (cand * longint'(Two32) - code_dither(chip_abs) <= phi) return int'(cand);
      end
      return int'(first - 1);
    endfunction

    // The adjustment is made at the block start, where the correlator's generator position three
    // composite chips behind the prompt may still be in the period before. Crossing into the
    // prompt's period from there, that position restarts from the CL reset state when the
    // adjusted period is 0 and otherwise steps on, past the end of the CL code when the old
    // period was 0.
    function void hold_prompt_sequence(int unsigned adjusted);
      int unsigned modulus;
      modulus = period_modulus(mode);
      held_on = 1;
      held_period = adjusted;
      held_prev = CmLength * ((code_period + modulus - 1) % modulus);
      held_start = CmLength * code_period;
      if (code_chip < 3 && adjusted == 0) held_start = 0;
      else if (code_chip < 3 && code_period == 0) held_start = ClLength;
    endfunction

    function bit held_chip(int unsigned period, int unsigned cl_index);
      int unsigned index;
      index = ((period == held_period) ? held_start : held_prev) + cl_index;
      if (index < ClLength) return cl_table.states[index][0];
      if (held_tail == null)
        held_tail = hwk_lfsr_table::run(lfsr_next(cl_table.states[ClLength-1], cfg.poly), cfg.poly,
                                        CmLength);
      return held_tail.states[index-ClLength][0];
    endfunction

    // a load lands on the nco epoch, but the dithered prompt can still sit on the last CL chip
    // of the old period for a few samples. That chip keeps the value of the generator as it was
    // before the load.
    function bit search_chip(int unsigned arm_slot, int unsigned cl_index);
      int unsigned steps;
      steps = (cl_index + CmLength - search_index[arm_slot]) % CmLength;
      if (steps > 2) begin
        steps = (cl_index + CmLength - old_index[arm_slot]) % CmLength;
        if (steps > 2) begin
          search_clean[arm_slot] = 0;
          return search_state[arm_slot][0];
        end
        repeat (steps) old_state[arm_slot] = lfsr_next(old_state[arm_slot], cfg.poly);
        old_index[arm_slot] = cl_index;
        if (!old_clean[arm_slot]) search_clean[arm_slot] = 0;
        return old_state[arm_slot][0];
      end
      repeat (steps) search_state[arm_slot] = lfsr_next(search_state[arm_slot], cfg.poly);
      search_index[arm_slot] = cl_index;
      return search_state[arm_slot][0];
    endfunction

    function void emit_latch(latch_kind_e kind, longint unsigned sample, nco_rates_t rates,
                             hwk_block_result result);
      latch_t latch;
      latch.kind = kind;
      latch.chan = channel_t'(chan);
      latch.gen = gen;
      latch.sample = sample;
      latch.nco = nco_now();
      latch.rates = rates;
      result.latches.push_back(latch);
    endfunction

    function void process_block(longint unsigned block, sample_t samples[256],
                                block_events_t events, hwk_block_result result);
      nco_rates_t rates;
      longint unsigned sample;
      longint unsigned span;
      longint unsigned base;
      longint unsigned chip_abs;
      longint offsets[NumArms];
      int unsigned length;
      int unsigned modulus;
      int unsigned table_index;
      int unsigned prompt_index;
      int unsigned chip_index;
      int unsigned chip_period;
      int unsigned slot;
      int unsigned arm_slot;
      int x_i;
      int x_q;
      int y_i;
      int y_q;
      int chip_rel;
      bit chip_bit;
      bit clean_before[NumSearchArms];
      bit prompt_bit;
      bit take_span;
      int arm_order[NumArms] = '{ArmPrompt, ArmVeryEarly, ArmEarly, ArmLate, ArmVeryLate};
      bit [32:0] code_sum;
      bit [31:0] rate_eff;
      model_entry_t entry;

      result.entries.delete();
      result.latches.delete();
      result.dumped = 0;
      result.ambiguous_epochs = 0;
      take_span = 0;
      if (!active) return;
      if (block != next_block)
        $error("model: channel %0d visited at block %0d, expected %0d", chan, block, next_block);
      next_block = block + 1;

      rates = rates_for(block);
      result.rates = rates;
      length = code_length(mode);
      modulus = period_modulus(mode);
      span = longint'(length) * modulus;

      offsets[ArmVeryEarly] = longint'(cfg.very_early_spacing) <<< 22;
      offsets[ArmEarly] = longint'(cfg.early_spacing) <<< 22;
      offsets[ArmPrompt] = 0;
      offsets[ArmLate] = -(longint'(cfg.early_spacing) <<< 22);
      offsets[ArmVeryLate] = -(longint'(cfg.very_early_spacing) <<< 22);

      // one-time step
      if (step_valid && step_block == block) begin
        phase = phase + {{32{step_carr[31]}}, step_carr};
        if (mode != ModeCa && step_period != 0) begin
          prompt_cl_free = 1;
          hold_prompt_sequence((code_period + step_period) % modulus);
        end
        code_period = (code_period + step_period) % modulus;
        step_valid = 0;
      end

      // epochs on a block edge where the code rate changes
      if (epoch_pending != ((code_chip == 0) && (code_frac < rates.code_rate)))
        result.ambiguous_epochs++;

      for (int n = 0; n < BlockSamples; n++) begin
        sample = block * BlockSamples + longint'(n);

        // code epoch events
        if (epoch_pending) begin
          foreach (search_clean[k]) clean_before[k] = search_clean[k];
          if (mode != ModeCa || rates.int_len == 0 || (code_period % rates.int_len) == 0) begin
            entry.kind = EntryDump;
            entry.chan = chan;
            entry.gen = gen;
            entry.sample = sample;
            entry.acc = acc;
            entry.code_period = code_period;
            entry.cl_unknown = '0;
            entry.prompt_cl_free = prompt_cl_free;
            if (mode == ModeClSearch || mode == ModeClVerify) begin
              foreach (search_clean[k]) entry.cl_unknown[k] = !search_clean[k];
            end
            result.entries.push_back(entry);
            result.dumped = 1;
            acc = '0;
            foreach (search_clean[k]) search_clean[k] = 0;
          end
          // the takeover defines the new period of every search arm that was defined before it
          if ((mode == ModeClSearch || mode == ModeClVerify) && take_on &&
              cl_load.period == period_count_t'(code_period)) begin
            foreach (search_clean[k]) search_clean[k] = clean_before[k];
          end
          if (mode == ModeClSearch || mode == ModeClVerify) begin
            foreach (search_state[k]) begin
              if (cl_load.valid[k] && cl_load.period == period_count_t'(code_period)) begin
                old_state[k] = search_state[k];
                old_index[k] = search_index[k];
                old_clean[k] = clean_before[k];
                search_state[k] = cl_load.state[k];
                search_index[k] = 0;
                search_clean[k] = 1;
              end
            end
          end
          if (mode != ModeCa && cl_take && cl_load.period == period_count_t'(code_period)) begin
            take_over(code_period, clean_before);
            take_span = 1;
          end
        end

        // measurement epoch and snapshot
        if (events.epoch_valid && events.epoch_offset == n) begin
          entry.kind = EntryEpoch;
          entry.chan = chan;
          entry.gen = gen;
          entry.sample = sample;
          entry.acc = '0;
          entry.code_period = code_period;
          entry.cl_unknown = '0;
          entry.prompt_cl_free = 0;
          result.entries.push_back(entry);
          emit_latch(LatchEpoch, sample, rates, result);
        end
        if (events.snap_valid && events.snap_offset == n && chan < NumL1Channels)
          emit_latch(LatchSnapshot, sample, rates, result);

        // carrier wipe-off
        table_index = int'((phase[31:0] + (bitrev8(int'(sample % 256)) << 16)) >> 24);
        x_i = 2 * int'(samples[n].i) + 1;
        x_q = 2 * int'(samples[n].q) + 1;
        y_i = x_i * hwk_carrier_table::cos_value[table_index]
            + x_q * hwk_carrier_table::sin_value[table_index];
        y_q = x_q * hwk_carrier_table::cos_value[table_index]
            - x_i * hwk_carrier_table::sin_value[table_index];

        // arms
        base = longint'(code_period) * length + code_chip;
        prompt_index = 0;
        prompt_bit = 0;
        foreach (arm_order[k]) begin
          int arm;
          arm = arm_order[k];
          if ((mode == ModeClSearch || mode == ModeClVerify) && arm != ArmPrompt) begin
            chip_rel = arm_chip(0, base, span);
          end else begin
            chip_rel = arm_chip(offsets[arm], base, span);
          end
          chip_abs = longint'(base + span + longint'(chip_rel)) % span;
          chip_index = int'(chip_abs % length);
          chip_period = int'(chip_abs / length);
          if (mode == ModeCa) begin
            slot = SlotCm;
            chip_bit = ca_code[chip_index];
          end else begin
            if (chip_period != arm_period[arm]) begin
              if (take_on && chip_period == int'(cl_load.period)) begin
                arm_taken[arm] = 1;
                if (arm == ArmPrompt) held_on = 0;
                if (take_table == null || take_table.states[0] != cl_load.state[0] ||
                    take_period != chip_period) begin
                  take_table = hwk_lfsr_table::run(cl_load.state[0], cfg.poly,
                                                   CmLength * (modulus - chip_period));
                  take_period = chip_period;
                end
              end else if (chip_period == 0 || chip_period != (arm_period[arm] + 1) % modulus) begin
                arm_taken[arm] = 0;
              end
              arm_period[arm] = chip_period;
            end
            slot = chip_index & 1;
            if (slot == SlotCm) begin
              chip_bit = cm_table.states[chip_index>>1][0];
            end else if ((mode == ModeClSearch || mode == ModeClVerify) && arm != ArmPrompt) begin
              arm_slot = (arm < ArmPrompt) ? arm : arm - 1;
              // a search arm lagging the takeover epoch takes the prompt's chip (interface
              // specification, "Takeover load")
              if (take_span && chip_index == length - 1 &&
                  (chip_period + 1) % modulus == int'(cl_load.period)) begin
                chip_bit = prompt_bit;
                take_held++;
              end else if (arm_taken[arm]) begin
                chip_bit = take_table.states[CmLength*((chip_period+modulus-take_period)%modulus)+
                                             (chip_index>>1)][0];
              end else begin
                chip_bit = search_chip(arm_slot, chip_index >> 1);
              end
            end else if (arm_taken[arm]) begin
              chip_bit = take_table.states[CmLength*((chip_period+modulus-take_period)%modulus)+
                                           (chip_index>>1)][0];
            end else if (arm == ArmPrompt && held_on &&
                         (chip_period == held_period ||
                          chip_period == (held_period + modulus - 1) % modulus)) begin
              chip_bit = held_chip(chip_period, chip_index >> 1);
            end else begin
              chip_bit = cl_table.states[CmLength*chip_period+(chip_index>>1)][0];
            end
          end
          if (arm == ArmPrompt) prompt_bit = chip_bit;
          if (chip_bit) begin
            acc[arm][slot].i = acc[arm][slot].i - y_i;
            acc[arm][slot].q = acc[arm][slot].q - y_q;
          end else begin
            acc[arm][slot].i = acc[arm][slot].i + y_i;
            acc[arm][slot].q = acc[arm][slot].q + y_q;
          end
        end

        // carrier nco
        rate_eff = rates.carr_rate;
        if (rates.aid_en) begin
          rate_eff = rate_eff + rates.aid_q;
          rho = rho + rates.aid_r;
          if (rho >= AidModulus) begin
            rho   = rho - AidModulus;
            phase = phase + 64'd1;
          end
        end
        phase = phase + {{32{rate_eff[31]}}, rate_eff};

        // code nco
        code_sum = {1'b0, code_frac} + {1'b0, rates.code_rate};
        code_frac = code_sum[31:0];
        epoch_pending = 0;
        if (code_sum[32]) begin
          code_chip = code_chip + 1;
          if (code_chip == length) begin
            code_chip = 0;
            code_period = (code_period + 1) % modulus;
            epoch_pending = 1;
          end
        end
      end

      result.nco = nco_now();
    endfunction
  endclass

  // model self-checks against published code values
  function automatic int unsigned model_self_check();
    int unsigned errors;
    int unsigned first_chips[38] = '{
        0,
        'o1440,
        'o1620,
        'o1710,
        'o1744,
        'o1133,
        'o1455,
        'o1131,
        'o1454,
        'o1626,
        'o1504,
        'o1642,
        'o1750,
        'o1764,
        'o1772,
        'o1775,
        'o1776,
        'o1156,
        'o1467,
        'o1633,
        'o1715,
        'o1746,
        'o1763,
        'o1063,
        'o1706,
        'o1743,
        'o1761,
        'o1770,
        'o1774,
        'o1127,
        'o1453,
        'o1625,
        'o1712,
        'o1745,
        'o1713,
        'o1134,
        'o1456,
        'o1713
    };
    int unsigned t1;
    int unsigned t2;
    int unsigned chips;
    bit [9:0] g1;
    bit [9:0] g2;
    errors = 0;

    // first ten chips, IS-GPS-200 Table 3-Ia
    for (int unsigned prn = 1; prn <= MaxPrn; prn++) begin
      ca_tap_pair(prn, t1, t2);
      g1 = GoldAllOnes;
      g2 = GoldAllOnes;
      chips = 0;
      for (int k = 0; k < 10; k++) begin
        chips = (chips << 1) | (g1[9] ^ g2[t1-1] ^ g2[t2-1]);
        g1 = g1_next(g1);
        g2 = g2_next(g2);
      end
      if (chips != first_chips[prn]) begin
        $display("model self-check: PRN %0d first chips %o, expected %o", prn, chips,
                 first_chips[prn]);
        errors++;
      end
    end

    // PRN 1 end states, IS-GPS-200 Table 3-IIa
    if (lfsr_state_at(27'o742417664, GpsPoly, CmLength - 1) != 27'o552566002) errors++;
    if (lfsr_state_at(27'o624145772, GpsPoly, ClLength - 1) != 27'o267724236) errors++;

    // carrier table symmetry and peak
    hwk_carrier_table::build();
    if (hwk_carrier_table::cos_value[0] != 127 || hwk_carrier_table::sin_value[64] != 127 ||
        hwk_carrier_table::cos_value[128] != -127 || hwk_carrier_table::sin_value[32] != 90)
      errors++;
    return errors;
  endfunction

endpackage
