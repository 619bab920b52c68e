package hwk_corr_pkg;

  import hwk_pkg::*;
  import hwk_code_pkg::*;

  // widths
  localparam int unsigned DistW = 35;
  localparam int unsigned OffsetPhaseW = 35;
  localparam int unsigned LevelW = 5;
  localparam int unsigned TableW = 8;
  localparam int unsigned ProductW = LevelW + TableW;
  localparam int unsigned RotatedW = ProductW + 1;
  localparam int unsigned LaneSumW = RotatedW + 1;
  localparam int unsigned PartW = 24;
  localparam int unsigned BeatW = 7;
  localparam int unsigned NumLanes = 2;
  localparam int unsigned SpacingShift = 22;
  localparam int unsigned DitherShift = 19;
  localparam int unsigned ChainLen = 8;
  localparam int unsigned BackSteps = 3;

  // output queue sizes, each a fifo and its output register
  localparam int unsigned EntryQueue = 8;
  localparam int unsigned AccQueue = 3;
  localparam int unsigned WbQueue = 2;
  localparam int unsigned EntriesPerVisit = 2;

  // code geometry
  localparam chip_count_t CaChipLast = chip_count_t'(CaLength - 1);
  localparam chip_count_t L2ChipLast = chip_count_t'(L2CompositeLength - 1);
  localparam period_count_t CaPeriodLast = period_count_t'(CaPeriodsPerBit - 1);
  localparam period_count_t L2PeriodLast = period_count_t'(CmPeriodsPerCl - 1);
  localparam code_rate_t MinCodeRate = 32'h0800_0000;
  localparam code_rate_t MaxCodeRate = 32'h2000_0000;

  // code_gen layout
  localparam int unsigned GenBaseA = 0;
  localparam int unsigned GenBaseB = GenBaseA + LfsrW;
  localparam int unsigned GenSearch = GenBaseB + LfsrW;
  localparam int unsigned GenEpochFlag = GenSearch + NumSearchArms * LfsrW;

  typedef logic signed [DistW-1:0] dist_t;
  typedef logic signed [OffsetPhaseW-1:0] arm_offset_t;
  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [LaneSumW-1:0] lane_sum_t;
  typedef logic signed [RotatedW-1:0] rotated_t;
  typedef logic [BeatW-1:0] beat_t;

  // generator position of one arm or of the base
  typedef struct packed {
    lfsr_state_t   state_a;
    lfsr_state_t   state_b;
    chip_count_t   idx;
    period_count_t period;
  } gen_pos_t;

  // an arm is armed when a load reaches it on the last chip of the old period
  typedef struct packed {
    dist_t    remaining;
    dist_t    step;
    gen_pos_t pos;
    logic     armed;
    logic     held;
  } arm_state_t;

  typedef arm_state_t [NumArms-1:0] arm_set_t;

  typedef struct packed {
    phase_frac_t   carr_frac;
    cycle_count_t  carr_lag;
    logic          carr_carry;
    aid_rem_t      rem_cur;
    aid_rem_t      rem_mid;
    aid_rem_t      rem_ahead;
    logic [1:0]    aid_carry;
    phase_frac_t   code_frac;
    chip_count_t   code_chip;
    period_count_t code_period;
    logic          epoch_pend;
    gen_pos_t      base;
    arm_set_t      arm;
  } run_state_t;

  typedef struct packed {
    channel_t                   chan;
    generation_t                gen;
    block_t                     block;
    logic                       l2;
    logic                       search;
    nco_rates_t                 rates;
    carr_rate_t                 rate_eff;
    code_rate_t                 code_rate;
    code_rate_t                 code_rate2;
    dist_t                      span;
    aid_rem_t                   aid_r;
    chip_count_t                chip_last;
    period_count_t              period_last;
    logic [CaPeriodsPerBit-1:0] dump_mask;
    ca_taps_t                   taps;
    lfsr_state_t                cm_reset;
    lfsr_state_t                cl_reset;
    cl_load_t                   cl_load;
    logic                       cl_take;
    logic                       epoch_valid;
    offset_t                    epoch_offset;
    logic                       snap_valid;
    offset_t                    snap_offset;
    acc_t                       acc;
  } visit_param_t;

  // what the finish step needs of a visit, captured on its last beat
  typedef struct packed {
    channel_t                        chan;
    generation_t                     gen;
    block_t                          block;
    logic                            epoch_valid;
    offset_t                         epoch_offset;
    logic                            dumped;
    offset_t                         dump_offset;
    period_count_t                   dump_period;
    phase_frac_t                     carr_frac;
    cycle_count_t                    carr_lag;
    logic                            carr_carry;
    aid_rem_t                        rem_cur;
    phase_frac_t                     code_frac;
    chip_count_t                     code_chip;
    period_count_t                   code_period;
    logic                            epoch_pend;
    lfsr_state_t                     base_a;
    lfsr_state_t                     base_b;
    lfsr_state_t [NumSearchArms-1:0] search_b;
    acc_t                            acc;
  } visit_end_t;

  // per-lane replica of one arm
  typedef struct packed {
    logic chip;
    logic slot;
  } replica_t;

  typedef replica_t [NumArms-1:0] arm_replica_t;

  function automatic logic [7:0] dither_index(chip_count_t idx, logic l2);
    return l2 ? idx[8:1] : idx[7:0];
  endfunction

  // code dither d(m) of the edge that starts chip index idx
  function automatic dist_t edge_dither(chip_count_t idx, logic l2);
    logic signed [9:0] centred;
    centred = $signed({1'b0, bit_reverse8(dither_index(idx, l2)), 1'b0}) - 10'sd255;
    return dist_t'(centred) <<< DitherShift;
  endfunction

  function automatic chip_count_t chip_next(chip_count_t idx, chip_count_t last);
    return (idx == last) ? '0 : idx + 1'b1;
  endfunction

  function automatic period_count_t period_next(period_count_t period, period_count_t last);
    return (period == last) ? '0 : period + 1'b1;
  endfunction

  // chip index k ahead or behind, for a small constant k
  function automatic logic chip_wraps_ahead(chip_count_t idx, chip_count_t last, int unsigned k);
    return idx > last - chip_count_t'(k);
  endfunction

  function automatic chip_count_t chip_ahead(chip_count_t idx, chip_count_t last, int unsigned k);
    return chip_wraps_ahead(idx, last, k) ? idx + chip_count_t'(k) - last - 1'b1 :
        idx + chip_count_t'(k);
  endfunction

  function automatic chip_count_t chip_behind(chip_count_t idx, chip_count_t last, int unsigned k);
    return (idx < chip_count_t'(k)) ? idx + last + 1'b1 - chip_count_t'(k) : idx - chip_count_t'(k);
  endfunction

  // distance step after an edge, T(m+2) - T(m+1) - 2V with m the current chip
  function automatic dist_t edge_step(chip_count_t idx, chip_count_t last, logic l2, dist_t span);
    logic signed [9:0] delta;
    delta = $signed({2'b00, bit_reverse8(dither_index(chip_ahead(idx, last, 1), l2))}) -
        $signed({2'b00, bit_reverse8(dither_index(chip_ahead(idx, last, 2), l2))});
    return span + (dist_t'(delta) <<< (DitherShift + 1));
  endfunction

  function automatic logic ca_value(lfsr_state_t state, ca_taps_t taps);
    gold_state_t g1;
    gold_state_t g2;
    g1 = state[GoldW-1:0];
    g2 = state[2*GoldW-1:GoldW];
    return ca_chip(g1[GoldW-1], g2, taps);
  endfunction

  // code bit of a generator position
  function automatic logic gen_value(gen_pos_t pos, logic l2, ca_taps_t taps);
    logic result;
    result = pos.idx[0] ? pos.state_b[0] : pos.state_a[0];
    if (!l2) begin
      result = ca_value(pos.state_a, taps);
    end
    return result;
  endfunction

  // one chip forward, with the period restarts of every code
  function automatic gen_pos_t gen_advance(gen_pos_t pos, logic l2, chip_count_t chip_last,
                                           period_count_t period_last, lfsr_state_t poly,
                                           lfsr_state_t cm_reset, lfsr_state_t cl_reset);
    gen_pos_t result;
    logic wrap;
    wrap = (pos.idx == chip_last);
    result = pos;
    result.idx = chip_next(pos.idx, chip_last);
    if (wrap) begin
      result.period = period_next(pos.period, period_last);
    end
    if (!l2) begin
      if (wrap) begin
        result.state_a = lfsr_state_t'({2 * GoldW{1'b1}});
      end else begin
        result.state_a = lfsr_state_t'({
          g2_step(pos.state_a[2*GoldW-1:GoldW]), g1_step(pos.state_a[GoldW-1:0])
        });
      end
      result.state_b = '0;
    end else if (pos.idx[0]) begin
      result.state_a = wrap ? cm_reset : lfsr_step(pos.state_a, poly);
      result.state_b = (wrap && pos.period == period_last) ? cl_reset :
          lfsr_step(pos.state_b, poly);
    end
    return result;
  endfunction

  // the handover takeover restarts the cl generator from the loaded state as it enters the
  // taken period, in place of its next state or the cl reset state
  function automatic gen_pos_t gen_take(gen_pos_t origin, gen_pos_t moved, chip_count_t chip_last,
                                        logic take, cl_load_t load);
    gen_pos_t result;
    result = moved;
    if (take && origin.idx == chip_last && moved.period == load.period) begin
      result.state_b = load.state[0];
    end
    return result;
  endfunction

  // one chip back, which is not exact on L2 across the start of a code period
  function automatic gen_pos_t gen_retreat(gen_pos_t pos, logic l2, chip_count_t chip_last,
                                           period_count_t period_last, lfsr_state_t poly);
    gen_pos_t result;
    logic wrap;
    wrap = (pos.idx == '0);
    result = pos;
    result.idx = wrap ? chip_last : pos.idx - 1'b1;
    if (wrap) begin
      result.period = (pos.period == '0) ? period_last : pos.period - 1'b1;
    end
    if (!l2) begin
      result.state_a = lfsr_state_t'({
        g2_step_back(pos.state_a[2*GoldW-1:GoldW]), g1_step_back(pos.state_a[GoldW-1:0])
      });
    end else if (!pos.idx[0]) begin
      result.state_a = lfsr_step_back(pos.state_a, poly);
      result.state_b = lfsr_step_back(pos.state_b, poly);
    end
    return result;
  endfunction

  // one step of the mod-77 aiding remainder
  function automatic logic [AidRemW:0] aid_step(aid_rem_t rem, aid_rem_t r);
    logic [AidRemW:0] total;
    logic [AidRemW:0] result;
    total  = {1'b0, rem} + {1'b0, r};
    result = {1'b0, total[AidRemW-1:0]};
    if (total >= (AidRemW + 1)'(AidModulus)) begin
      result = {1'b1, AidRemW'(total - (AidRemW + 1)'(AidModulus))};
    end
    return result;
  endfunction

  // periods of a bit at which a c/a dump falls
  function automatic logic [CaPeriodsPerBit-1:0] every_nth(int unsigned length);
    logic [CaPeriodsPerBit-1:0] mask;
    for (int unsigned p = 0; p < CaPeriodsPerBit; p++) begin
      mask[p] = (p % length) == 0;
    end
    return mask;
  endfunction

  localparam logic [CaPeriodsPerBit-1:0] DumpEvery1 = every_nth(1);
  localparam logic [CaPeriodsPerBit-1:0] DumpEvery2 = every_nth(2);
  localparam logic [CaPeriodsPerBit-1:0] DumpEvery4 = every_nth(4);
  localparam logic [CaPeriodsPerBit-1:0] DumpEvery5 = every_nth(5);
  localparam logic [CaPeriodsPerBit-1:0] DumpEvery10 = every_nth(10);
  localparam logic [CaPeriodsPerBit-1:0] DumpEvery20 = every_nth(20);

  function automatic logic [CaPeriodsPerBit-1:0] dump_mask_of(int_len_t int_len);
    logic [CaPeriodsPerBit-1:0] mask;
    case (int_len)
      5'd2: mask = DumpEvery2;
      5'd4: mask = DumpEvery4;
      5'd5: mask = DumpEvery5;
      5'd10: mask = DumpEvery10;
      5'd20: mask = DumpEvery20;
      default: mask = DumpEvery1;
    endcase
    return mask;
  endfunction

  function automatic arm_offset_t arm_offset(arm_e arm, spacing_t early, spacing_t very_early);
    arm_offset_t early_phase;
    arm_offset_t very_early_phase;
    arm_offset_t offset;
    early_phase = arm_offset_t'({1'b0, early}) <<< SpacingShift;
    very_early_phase = arm_offset_t'({1'b0, very_early}) <<< SpacingShift;
    case (arm)
      ArmVeryEarly: offset = very_early_phase;
      ArmEarly: offset = early_phase;
      ArmLate: offset = -early_phase;
      ArmVeryLate: offset = -very_early_phase;
      ArmPrompt: offset = '0;
      default: offset = '0;
    endcase
    return offset;
  endfunction

  // search load slot of an arm, or NumSearchArms for the prompt
  function automatic int unsigned search_slot(int unsigned arm);
    int unsigned slot;
    case (arm)
      0: slot = 0;
      1: slot = 1;
      3: slot = 2;
      4: slot = 3;
      default: slot = NumSearchArms;
    endcase
    return slot;
  endfunction

endpackage
