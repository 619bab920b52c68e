package tb_meas_pkg;
  import hwk_pkg::*;

  localparam logic [15:0] EpochPeriodReg = 16'h0600;
  localparam logic [15:0] EpochStartLoReg = 16'h0604;
  localparam logic [15:0] EpochStartHiReg = 16'h0608;
  localparam logic [15:0] EpochCtrlReg = 16'h060C;
  localparam logic [15:0] EpochCountReg = 16'h0610;
  localparam logic [15:0] ViewSeqReg = 16'h0614;
  localparam logic [15:0] ViewReg = 16'h2000;

  localparam int unsigned PeriodMin = 163680;
  localparam int unsigned PeriodMax = 16368000;

  // seeded generator (xorshift64*)
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned next32();
      return int'(next64() >> 32);
    endfunction

    function int unsigned below(int unsigned bound);
      return (bound == 0) ? 0 : next32() % bound;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // what one channel delivered for one epoch
  class chan_epoch;
    chan_mode_e         mode;
    generation_t        gen;
    bit                 latch_ok;
    bit                 field_ok;
    nco_state_t         nco;
    nco_rates_t         rates;
    iq_t                prompt;
    lock_flags_t        lock;
    logic        [15:0] cn0;
  endclass

  // one epoch set, and the records the specification gives for it
  class epoch_set;
    longint unsigned sample;
    int unsigned     number;
    bit              sample_loss;
    channel_mask_t   overrun;
    chan_epoch       chan        [NumChannels];

    function new();
      foreach (chan[c]) chan[c] = new();
    endfunction

    function bit has_record(int unsigned c);
      return chan[c].mode != ModeOff;
    endfunction

    function record_t record(int unsigned c);
      record_t rec;
      chan_epoch e;
      bit valid;
      e = chan[c];
      valid = e.latch_ok && e.field_ok;
      rec = '0;
      if (!has_record(c)) return rec;
      rec[0+:64] = sample;
      if (valid) begin
        rec[64+:32] = e.nco.carr_frac;
        rec[96+:32] = e.nco.carr_int;
        rec[128+:32] = e.nco.code_frac;
        rec[160+:15] = e.nco.code_chip;
        rec[176+:7] = e.nco.code_period;
        rec[184+:7] = e.nco.aid_rem;
        rec[192+:32] = e.rates.carr_rate;
        rec[224+:32] = e.rates.code_rate;
        rec[256+:32] = e.prompt.i;
        rec[288+:32] = e.prompt.q;
        rec[320+:32] = e.rates.aid_q;
        rec[352+:7] = e.rates.aid_r;
        rec[359] = e.rates.aid_en;
        rec[360+:5] = e.rates.int_len;
        rec[368+:16] = e.cn0;
        rec[408] = 1'b1;
        rec[409] = e.lock.phase_lock;
        rec[410] = e.lock.code_lock;
        rec[411] = e.lock.bit_sync;
        rec[412] = e.lock.slip;
        rec[416+:2] = e.lock.state;
      end
      rec[384+:6] = 6'(c);
      rec[392+:3] = e.mode;
      rec[400+:8] = e.gen;
      rec[413] = overrun[c];
      rec[414] = sample_loss;
      rec[448+:32] = number;
      return rec;
    endfunction
  endclass

  // epoch schedule as the specification defines it
  class schedule_model;
    int unsigned     period;
    longint unsigned start;
    bit              enable;
    longint unsigned next;
    bit              next_valid;

    function new();
      period = PeriodMin;
      start = 0;
      enable = 0;
      next_valid = 0;
    endfunction

    function bit begun(longint unsigned value, longint unsigned round);
      return (value >> 8) <= round;
    endfunction

    // returns 1 when the write is refused
    function bit write(logic [15:0] addr, logic [31:0] value, longint unsigned round);
      longint unsigned candidate;
      case (addr)
        EpochPeriodReg: begin
          if (value < PeriodMin || value > PeriodMax) return 1;
          period = value;
        end
        EpochStartLoReg: start[31:0] = value;
        EpochStartHiReg: begin
          candidate = {value, start[31:0]};
          if (enable) begin
            if (begun(candidate, round)) return 1;
            next = candidate;
            next_valid = 1;
          end
          start = candidate;
        end
        EpochCtrlReg: begin
          if (value[0] && !enable) begin
            if (begun(start, round)) return 1;
            next = start;
            next_valid = 1;
            enable = 1;
          end else if (!value[0]) begin
            enable = 0;
            next_valid = 0;
          end
        end
        default: return 1;
      endcase
      return 0;
    endfunction

    function logic [31:0] read(logic [15:0] addr);
      case (addr)
        EpochPeriodReg: return period;
        EpochStartLoReg: return start[31:0];
        EpochStartHiReg: return start[63:32];
        EpochCtrlReg: return {31'b0, enable};
        default: return 0;
      endcase
    endfunction

    function void take();
      next = next + period;
    endfunction
  endclass

endpackage
