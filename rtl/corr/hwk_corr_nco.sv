`include "hwk_assert.svh"

module hwk_corr_nco
  import hwk_pkg::*;
  import hwk_corr_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  lfsr_state_t                      lfsr_poly_i,
    input  logic                             beat_i,
    input  sample_duo_t                      duo_i,
    input  visit_param_t                     setup_param_i,
    input  run_state_t                       setup_state_i,
    output logic                             lane_valid_o,
    output logic                             lane_first_o,
    output logic                             lane_last_o,
    output sample_duo_t                      lane_duo_o,
    output logic         [NumLanes-1:0][7:0] lane_index_o,
    output arm_replica_t [NumLanes-1:0]      lane_replica_o,
    output logic         [NumLanes-1:0]      lane_after_o,
    output logic                             end_valid_o,
    output visit_end_t                       end_o,
    output logic                             latch_valid_o,
    output latch_t                           latch_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned CopyState = NumArms;
  localparam int unsigned CopyParam = NumArms + 1;
  localparam int unsigned NumCopies = NumArms + 2;

  beat_t                         beat_q;
  logic                          first_q;
  logic                          last_q;
  logic          [NumCopies-1:0] first_copy;
  logic          [NumCopies-1:0] load_copy;
  visit_param_t                  param_q;
  visit_param_t                  param;
  run_state_t                    state_q;
  run_state_t                    source;
  run_state_t                    next;
  arm_set_t                      arm_state;
  arm_set_t                      arm_next;
  arm_replica_t                  lane0;
  arm_replica_t                  lane1;
  arm_replica_t                  arm_lane0;
  arm_replica_t                  arm_lane1;

  // carrier
  logic          [         32:0] carr_odd;
  logic          [         32:0] carr_pair;
  logic          [    AidRemW:0] rem_third;
  logic          [    AidRemW:0] rem_fourth;

  // code
  logic          [         32:0] code_odd;
  logic          [         32:0] code_pair;
  logic                          carry_first;
  logic                          carry_any;
  logic                          wrap;
  chip_count_t                   chip_inc;
  period_count_t                 period_inc;
  chip_count_t                   chip_odd;
  period_count_t                 period_odd;

  // dumps
  logic                          dumped_q;
  offset_t                       dump_offset_q;
  period_count_t                 dump_period_q;
  logic                          dumped;
  logic                          dump_even;
  logic                          dump_odd;
  logic                          after_even;
  logic                          after_odd;

  // beat position of the running stream
  // Keep sits on the process, because yosys ignores it on a signal when it merges identical
  // flops. A merge of the flag with its copies would put all their loads on one flop.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      first_q <= 1'b1;
      last_q  <= 1'b0;
    end else if (beat_i) begin
      beat_q  <= beat_q + 1'b1;
      first_q <= last_q;
      last_q  <= (beat_q == beat_t'(VisitBeats - 2));
    end
  end

  // The first-beat flag is copied once per arm, once for the state and once for the parameters,
  // because each copy drives the load select of several hundred flops. Each copy feeds its own
  // output back through the hold, and keep holds them apart if synthesis folds the hold away.
  for (genvar a = 0; a < NumCopies; a++) begin : g_first_copy
    (* keep *) logic copy_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        copy_q <= 1'b1;
      end else if (beat_i) begin
        copy_q <= last_q;
      end
    end

    assign first_copy[a] = copy_q;
    assign load_copy[a]  = beat_i ? last_q : copy_q;
  end

  // setup load
  // The setup stage holds its outputs from the cycle it finishes until beat 0, and beat 0 comes
  // at least one cycle after the ring request. The running parameters and state therefore load
  // the setup values on every cycle from the last beat of a visit until the cycle before beat 0,
  // so no first-beat select sits in front of the recurrences.
  visit_param_t run_param_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      run_param_q <= '0;
    end else if (load_copy[CopyParam]) begin
      run_param_q <= setup_param_i;
    end
  end

  assign param = run_param_q;

  always_comb begin
    source = state_q;
    source.arm = arm_state;
  end

  // carrier phase, two samples per beat
  assign carr_odd = {1'b0, source.carr_frac} + {1'b0, param.rate_eff} + 33'(source.aid_carry[0]);
  assign carr_pair = {1'b0, source.carr_frac} + {1'b0, param.rate_eff[30:0], source.aid_carry[0]}
                   + 33'(source.aid_carry[1]);

  // aiding remainder runs one beat ahead of the phase
  assign rem_third = aid_step(source.rem_ahead, param.aid_r);
  assign rem_fourth = aid_step(rem_third[AidRemW-1:0], param.aid_r);

  // prompt code phase
  assign code_odd = {1'b0, source.code_frac} + {1'b0, param.code_rate};
  assign code_pair = {1'b0, source.code_frac} + {1'b0, param.code_rate2};
  assign carry_first = code_odd[32];
  assign carry_any = code_pair[32];
  assign wrap = (source.code_chip == param.chip_last);
  assign chip_inc = chip_next(source.code_chip, param.chip_last);
  assign period_inc = period_next(source.code_period, param.period_last);
  assign chip_odd = carry_first ? chip_inc : source.code_chip;
  assign period_odd = (carry_first && wrap) ? period_inc : source.code_period;

  // dumps at code epochs
  function automatic logic dump_at(logic [CaPeriodsPerBit-1:0] mask, logic l2,
                                   period_count_t period);
    logic [(1<<PeriodW)-1:0] padded;
    padded = (1 << PeriodW)'(mask);
    return l2 || padded[period];
  endfunction

  assign dumped = dumped_q;
  assign dump_even = source.epoch_pend && dump_at(param.dump_mask, param.l2, source.code_period);
  assign dump_odd = carry_first && wrap && dump_at(param.dump_mask, param.l2, period_inc);
  assign after_even = dumped || dump_even;
  assign after_odd = after_even || dump_odd;

  always_comb begin
    next = source;
    next.carr_frac = carr_pair[31:0];
    next.carr_lag = source.carr_lag + {32{param.rate_eff[31]}} + 32'(source.carr_carry);
    next.carr_carry = carr_pair[32];
    next.rem_cur = source.rem_ahead;
    next.rem_mid = rem_third[AidRemW-1:0];
    next.rem_ahead = rem_fourth[AidRemW-1:0];
    next.aid_carry = {rem_fourth[AidRemW], rem_third[AidRemW]};
    next.code_frac = code_pair[31:0];
    next.code_chip = carry_any ? chip_inc : source.code_chip;
    next.code_period = (carry_any && wrap) ? period_inc : source.code_period;
    next.epoch_pend = carry_any && !carry_first && wrap;
    if (carry_any) begin
      next.base = gen_advance(
        source.base,
        param.l2,
        param.chip_last,
        param.period_last,
        lfsr_poly_i,
        param.cm_reset,
        param.cl_reset
      );
      next.base = gen_take(source.base, next.base, param.chip_last, param.cl_take, param.cl_load);
    end
    next.arm = arm_next;
  end

  // arms
  for (genvar a = 0; a < NumArms; a++) begin : g_arm
    localparam int unsigned Slot = search_slot(a);
    logic        load_even;
    logic        load_odd;
    lfsr_state_t load_state;
    logic        take_even;
    logic        take_odd;

    if (Slot < NumSearchArms) begin : g_search
      logic enabled;
      assign enabled = param.search && param.cl_load.valid[Slot];
      assign load_even = enabled && source.epoch_pend && source.code_period == param.cl_load.period;
      assign load_odd = enabled && carry_first && wrap && period_inc == param.cl_load.period;
      assign load_state = param.cl_load.state[Slot];
    end else begin : g_prompt
      assign load_even  = 1'b0;
      assign load_odd   = 1'b0;
      assign load_state = '0;
    end

    // A search arm that lags the takeover epoch on the last chip of the period before takes the
    // prompt's chip there, because an arm the sequencer did not load holds no defined state.
    // On the prompt itself the selection changes nothing.
    logic hold_even;
    logic hold_odd;
    assign hold_even = param.search && after_even && take_even;
    assign hold_odd = param.search && after_odd && take_odd;
    assign lane0[a].chip = hold_even ? arm_lane0[ArmPrompt].chip : arm_lane0[a].chip;
    assign lane0[a].slot = arm_lane0[a].slot;
    assign lane1[a].chip = hold_odd ? arm_lane1[ArmPrompt].chip : arm_lane1[a].chip;
    assign lane1[a].slot = arm_lane1[a].slot;

    // search arms run at prompt timing, so the prompt sits on the same cl chip
    `HWK_ASSERT(take_hold_even_a, beat_i && hold_even |-> arm_lane0[ArmPrompt].slot, clk_i, rst_ni)
    `HWK_ASSERT(take_hold_odd_a, beat_i && hold_odd |-> arm_lane1[ArmPrompt].slot, clk_i, rst_ni)

    hwk_corr_arm u_arm (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .beat_i       (beat_i),
        .first_i      (first_copy[a]),
        .load_i       (load_copy[a]),
        .setup_i      (setup_state_i.arm[a]),
        .l2_i         (param.l2),
        .code_rate_i  (param.code_rate),
        .code_rate2_i (param.code_rate2),
        .span_i       (param.span),
        .chip_last_i  (param.chip_last),
        .period_last_i(param.period_last),
        .taps_i       (param.taps),
        .poly_i       (lfsr_poly_i),
        .cm_reset_i   (param.cm_reset),
        .cl_reset_i   (param.cl_reset),
        .load_even_i  (load_even),
        .load_odd_i   (load_odd),
        .load_state_i (load_state),
        .take_i       (param.cl_take),
        .take_load_i  (param.cl_load),
        .lane0_o      (arm_lane0[a]),
        .lane1_o      (arm_lane1[a]),
        .take_even_o  (take_even),
        .take_odd_o   (take_odd),
        .next_o       (arm_next[a]),
        .state_o      (arm_state[a])
    );
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= '0;
      dumped_q <= 1'b0;
    end else if (load_copy[CopyState]) begin
      state_q  <= setup_state_i;
      dumped_q <= 1'b0;
    end else if (beat_i) begin
      state_q  <= next;
      dumped_q <= after_odd;
    end
  end

  // the visit copy serves the end and the latches, which outlast the last beat
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      param_q <= '0;
      dump_offset_q <= '0;
      dump_period_q <= '0;
    end else if (beat_i) begin
      if (first_q) begin
        param_q <= param;
      end
      if (dump_even) begin
        dump_offset_q <= {beat_q, 1'b0};
        dump_period_q <= source.code_period;
      end else if (dump_odd) begin
        dump_offset_q <= {beat_q, 1'b1};
        dump_period_q <= period_inc;
      end
    end
  end

  // carrier table index with the sample-index dither
  function automatic logic [7:0] table_index(logic [15:0] phase, logic [7:0] sample);
    return 8'((phase + {8'h00, bit_reverse8(sample)}) >> 8);
  endfunction

  // lanes to the datapath
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_o <= 1'b0;
      lane_first_o <= 1'b0;
      lane_last_o  <= 1'b0;
    end else begin
      lane_valid_o <= beat_i;
      lane_first_o <= beat_i && first_q;
      lane_last_o  <= beat_i && last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_i) begin
      lane_duo_o <= duo_i;
      lane_index_o[0] <= table_index(source.carr_frac[31:16], {beat_q, 1'b0});
      lane_index_o[1] <= table_index(carr_odd[31:16], {beat_q, 1'b1});
      lane_replica_o[0] <= lane0;
      lane_replica_o[1] <= lane1;
      lane_after_o <= {after_odd, after_even};
    end
  end

  // end of visit
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_o <= 1'b0;
    end else begin
      end_valid_o <= beat_i && last_q;
    end
  end

  // the visit fields come from param_q, because the last beat is never the first
  always_ff @(posedge clk_i) begin
    if (beat_i && last_q) begin
      end_o.chan <= param_q.chan;
      end_o.gen <= param_q.gen;
      end_o.block <= param_q.block;
      end_o.epoch_valid <= param_q.epoch_valid;
      end_o.epoch_offset <= param_q.epoch_offset;
      end_o.acc <= param_q.acc;
      end_o.dumped <= after_odd;
      end_o.dump_offset <= dump_even ? {beat_q, 1'b0} : (dump_odd ? {beat_q, 1'b1} : dump_offset_q);
      end_o.dump_period <= dump_even ? source.code_period : (dump_odd ? period_inc : dump_period_q);
      end_o.carr_frac <= next.carr_frac;
      end_o.carr_lag <= next.carr_lag;
      end_o.carr_carry <= next.carr_carry;
      end_o.rem_cur <= next.rem_cur;
      end_o.code_frac <= next.code_frac;
      end_o.code_chip <= next.code_chip;
      end_o.code_period <= next.code_period;
      end_o.epoch_pend <= next.epoch_pend;
      end_o.base_a <= next.base.state_a;
      end_o.base_b <= next.base.state_b;
      for (int unsigned a = 0; a < NumArms; a++) begin
        if (search_slot(a) < NumSearchArms) begin
          end_o.search_b[search_slot(a)%NumSearchArms] <= param_q.search ? next.arm[a].pos.state_b :
              next.arm[ArmPrompt].pos.state_b;
        end
      end
    end
  end

  // latches
  typedef struct packed {
    logic         odd;
    cycle_count_t lag;
    logic         carry;
    logic         odd_carry;
    logic         rate_neg;
    nco_state_t   nco;
    offset_t      offset;
  } latch_capture_t;

  latch_capture_t       capture_d     [2];
  latch_capture_t       capture_q     [2];
  logic           [1:0] pending_q;
  logic           [1:0] hit;
  latch_t               latch_q;
  logic                 latch_valid_q;
  latch_t               ready_d       [2];
  latch_t               ready_q       [2];
  logic           [1:0] ready_valid_q;

  assign hit[0] = beat_i && param.epoch_valid && param.epoch_offset[7:1] == beat_q;
  assign hit[1] = beat_i && param.snap_valid && param.snap_offset[7:1] == beat_q;

  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      offset_t offset;
      offset = (k == 0) ? param.epoch_offset : param.snap_offset;
      capture_d[k].odd = offset[0];
      capture_d[k].lag = source.carr_lag;
      capture_d[k].carry = source.carr_carry;
      capture_d[k].odd_carry = carr_odd[32];
      capture_d[k].rate_neg = (param.rate_eff < 0);
      capture_d[k].offset = offset;
      capture_d[k].nco.carr_int = '0;
      capture_d[k].nco.carr_frac = offset[0] ? carr_odd[31:0] : source.carr_frac;
      capture_d[k].nco.aid_rem = offset[0] ? source.rem_mid : source.rem_cur;
      capture_d[k].nco.code_period = offset[0] ? period_odd : source.code_period;
      capture_d[k].nco.code_chip = offset[0] ? chip_odd : source.code_chip;
      capture_d[k].nco.code_frac = offset[0] ? code_odd[31:0] : source.code_frac;
    end
  end

  // the odd sample adds the rate sign word and its own carry to the integer cycles
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      logic [1:0] odd_step;
      odd_step = capture_q[k].odd ? {capture_q[k].rate_neg, capture_q[k].odd_carry} : 2'b00;
      ready_d[k].kind = (k == 0) ? LatchEpoch : LatchSnapshot;
      ready_d[k].chan = param_q.chan;
      ready_d[k].gen = param_q.gen;
      ready_d[k].sample = {param_q.block, capture_q[k].offset};
      ready_d[k].nco = capture_q[k].nco;
      ready_d[k].nco.carr_int = capture_q[k].lag + 32'(capture_q[k].carry)
          + ((odd_step == 2'b10) ? 32'hffff_ffff : 32'(odd_step == 2'b01));
      ready_d[k].rates = param_q.rates;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      ready_valid_q <= '0;
      latch_valid_q <= 1'b0;
    end else begin
      pending_q <= hit;
      latch_valid_q <= ready_valid_q[0] || ready_valid_q[1];
      ready_valid_q[0] <= pending_q[0];
      ready_valid_q[1] <= pending_q[1] || (ready_valid_q[1] && ready_valid_q[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (hit[k]) begin
        capture_q[k].odd <= capture_d[k].odd;
        capture_q[k].lag <= capture_d[k].lag;
        capture_q[k].carry <= capture_d[k].carry;
        capture_q[k].odd_carry <= capture_d[k].odd_carry;
        capture_q[k].rate_neg <= capture_d[k].rate_neg;
        capture_q[k].nco <= capture_d[k].nco;
        capture_q[k].offset <= capture_d[k].offset;
      end
      if (pending_q[k]) begin
        ready_q[k] <= ready_d[k];
      end
    end
    if (ready_valid_q[0]) begin
      latch_q <= ready_q[0];
    end else if (ready_valid_q[1]) begin
      latch_q <= ready_q[1];
    end
  end

  assign latch_valid_o = latch_valid_q;
  assign latch_o = latch_q;

  `HWK_ASSERT(first_copies_a, first_copy == {NumCopies{first_q}}, clk_i, rst_ni)
  `HWK_ASSERT(setup_held_a,
              beat_i && first_q |-> param == setup_param_i && state_q == setup_state_i, clk_i,
              rst_ni)
  `HWK_ASSERT(beat_flags_a,
              first_q == (beat_q == '0) && last_q == (beat_q == beat_t'(VisitBeats - 1)), clk_i,
              rst_ni)
  `HWK_ASSERT(one_dump_per_visit_a, beat_i |-> !(dumped && (dump_even || dump_odd)), clk_i, rst_ni)
  `HWK_ASSERT(code_rate_bound_a, beat_i |-> param.code_rate <= MaxCodeRate, clk_i, rst_ni)
  `HWK_ASSERT(code_rate_floor_a, beat_i |-> param.code_rate >= MinCodeRate, clk_i, rst_ni)
  `HWK_ASSERT(latch_kept_a, ready_valid_q[1] && ready_valid_q[0] |=> ready_valid_q[1], clk_i,
              rst_ni)

`ifndef SYNTHESIS
  // visit totals for the phase invariants
  logic [63:0] phase_start_q;
  phase_frac_t code_start_q;
  aid_rem_t    rem_start_q;
  logic [15:0] aid_carries_q;
  logic [15:0] chips_q;
  logic [63:0] phase_start;
  phase_frac_t code_start;
  aid_rem_t    rem_start;
  logic [15:0] aid_carries;
  logic [15:0] chips;
  logic [63:0] phase_end;

  assign phase_start = first_q ? {source.carr_lag + 32'(source.carr_carry), source.carr_frac} :
      phase_start_q;
  assign code_start = first_q ? source.code_frac : code_start_q;
  assign rem_start = first_q ? source.rem_cur : rem_start_q;
  assign aid_carries = (first_q ? 16'd0 : aid_carries_q) + 16'(source.aid_carry[0])
                     + 16'(source.aid_carry[1]);
  assign chips = (first_q ? 16'd0 : chips_q) + 16'(carry_any);
  assign phase_end = {next.carr_lag + 32'(next.carr_carry), next.carr_frac};

  always_ff @(posedge clk_i) begin
    if (beat_i) begin
      phase_start_q <= phase_start;
      code_start_q <= code_start;
      rem_start_q <= rem_start;
      aid_carries_q <= aid_carries;
      chips_q <= chips;
    end
  end

  `HWK_ASSERT(
      carrier_advance_a,
      beat_i && last_q |-> phase_end == phase_start + ({{32{param.rate_eff[31]}}, param.rate_eff} << OffsetW) + 64'(aid_carries),
      clk_i, rst_ni)
  `HWK_ASSERT(
      remainder_advance_a,
      beat_i && last_q |-> 32'(aid_carries) * AidModulus + 32'(next.rem_cur) == 32'(rem_start) + 32'(param.aid_r) * BlockSamples,
      clk_i, rst_ni)
  `HWK_ASSERT(
      code_advance_a,
      beat_i && last_q |-> {chips, next.code_frac} == {16'd0, code_start} + 48'(param.code_rate) * BlockSamples,
      clk_i, rst_ni)
`endif

endmodule
