`include "hwk_assert.svh"

module hwk_corr_setup
  import hwk_pkg::*;
  import hwk_code_pkg::*;
  import hwk_corr_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  lfsr_state_t              lfsr_poly_i,
    input  lfsr_state_t  [LfsrW-1:0] jump_row_i,
    input  logic                     start_i,
    input  visit_t                   visit_i,
    input  logic                     consume_i,
    output logic                     done_next_o,
    output visit_param_t             param_o,
    output run_state_t               state_o
);

  localparam int unsigned PhaseW = 3;
  localparam logic [PhaseW-1:0] PhaseIdle = 3'd0;
  localparam logic [PhaseW-1:0] PhaseDone = 3'd6;
  localparam logic [PhaseW-1:0] PhaseJump = 3'd7;

  localparam int unsigned ChainSplit = ChainLen / 2;

  typedef gen_pos_t [ChainLen-1:0] chain_t;

  // visit parameters formed in the first stage, the others are read from visit_q
  typedef struct packed {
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
    logic                       cl_take;
    logic                       snap_valid;
  } derived_t;
  typedef arm_offset_t [NumArms-1:0] arm_phase_t;

  logic          [       PhaseW-1:0] phase_q;
  logic          [       PhaseW-1:0] phase_d;
  visit_t                            visit_q;

  // first stage
  derived_t                          derived_q;
  visit_param_t                      param;
  nco_rates_t                        rates;
  logic                              step_hit;
  logic                              search;
  logic                              l2;
  chip_count_t                       chip_last;
  period_count_t                     period_last;
  logic          [             32:0] frac_sum;
  logic          [              7:0] period_sum;
  period_count_t                     period_start;
  gen_pos_t                          prompt_pos;
  gen_pos_t                          base_pos;
  aid_rem_t                          aid_r;
  logic          [        AidRemW:0] rem_first;
  logic          [        AidRemW:0] rem_second;
  arm_phase_t                        arm_phase;
  logic                              restart;

  logic                              frac_carry_q;
  logic                              step_neg_q;
  run_state_t                        state_q;
  arm_phase_t                        arm_phase_q;
  lfsr_state_t   [NumSearchArms-1:0] search_state_q;

  // end states of the previous period
  logic                              restart_first_q;
  logic                              restart_cl_q;
  logic                              jump_req_q;
  logic                              jump_cl_q;
  logic                              jump_ready;
  logic                              jump_done;
  lfsr_state_t                       jump_result;
  logic                              jump_finish;
  lfsr_state_t                       cm_end_q;
  lfsr_state_t                       cm_end;
  lfsr_state_t                       cl_end;

  // second stage
  chain_t                            chain;
  chain_t                            chain_q;
  dist_t         [      NumArms-1:0] dither_lo_q;
  dist_t         [      NumArms-1:0] dither_mid_q;
  dist_t         [      NumArms-1:0] dither_hi_q;

  // third stage
  logic signed   [              1:0] whole           [NumArms];
  logic signed   [              2:0] shift           [NumArms];
  dist_t         [      NumArms-1:0] dither_sel;
  logic signed   [              1:0] whole_q         [NumArms];
  dist_t         [      NumArms-1:0] dither_sel_q;

  // position t of a chain, written as a mux so that no index falls outside it
  function automatic gen_pos_t chain_at(chain_t positions, int t);
    gen_pos_t result;
    result = positions[0];
    for (int k = 1; k < int'(ChainLen); k++) begin
      if (t == k) begin
        result = positions[k];
      end
    end
    return result;
  endfunction

  // rates and one-time step in force for this block
  always_comb begin
    rates = visit_q.ctl.cur;
    if (visit_q.ctl.pend_valid && block_at_or_after(
            block_tag_t'(visit_q.block), visit_q.ctl.pend_block
        )) begin
      rates = visit_q.ctl.pend;
    end
    step_hit = visit_q.ctl.step.valid && (visit_q.ctl.step.block == block_tag_t'(visit_q.block));
    l2 = (visit_q.chan >= channel_t'(NumL1Channels));
    search = (visit_q.ctl.mode == ModeClSearch) || (visit_q.ctl.mode == ModeClVerify);
    chip_last = l2 ? L2ChipLast : CaChipLast;
    period_last = l2 ? L2PeriodLast : CaPeriodLast;
    aid_r = rates.aid_en ? rates.aid_r : '0;
  end

  // carrier phase with the step, period count with the adjustment
  always_comb begin
    frac_sum = {1'b0, visit_q.dyn.nco.carr_frac}
             + {1'b0, step_hit ? visit_q.ctl.step.carr_step : carr_rate_t'(0)};
    period_sum = {1'b0, visit_q.dyn.nco.code_period}
               + {1'b0, step_hit ? visit_q.ctl.step.period_adj : period_count_t'(0)};
    period_start = (period_sum > {1'b0, period_last}) ?
        period_count_t'(period_sum - 8'(period_last) - 8'd1) : period_count_t'(period_sum);
  end

  // aiding remainder two samples ahead
  assign rem_first  = aid_step(visit_q.dyn.nco.aid_rem, aid_r);
  assign rem_second = aid_step(rem_first[AidRemW-1:0], aid_r);

  // base generator position, three chips behind the prompt
  always_comb begin
    gen_pos_t pos;
    prompt_pos.state_a = visit_q.dyn.code_gen[GenBaseA+:LfsrW];
    prompt_pos.state_b = visit_q.dyn.code_gen[GenBaseB+:LfsrW];
    prompt_pos.idx = visit_q.dyn.nco.code_chip;
    prompt_pos.period = period_start;
    pos = prompt_pos;
    for (int unsigned k = 0; k < BackSteps; k++) begin
      pos.idx = chip_behind(prompt_pos.idx, chip_last, k);
      pos = gen_retreat(pos, l2, chip_last, period_last, lfsr_poly_i);
    end
    base_pos.idx = chip_behind(prompt_pos.idx, chip_last, BackSteps);
    base_pos.period = period_start;
    if (prompt_pos.idx < chip_count_t'(BackSteps)) begin
      base_pos.period = (period_start == '0) ? period_last : period_start - 1'b1;
    end
    base_pos.state_a = visit_q.dyn.fresh ? pos.state_a : prompt_pos.state_a;
    base_pos.state_b = visit_q.dyn.fresh ? pos.state_b : prompt_pos.state_b;
  end

  // A fresh L2 base that falls in the previous period cannot be stepped back across the
  // restart, so the CM state of its last chips, and the CL state too when the CL code restarts,
  // are jumped forward from the reset states by whole CM periods and stepped back once.
  assign restart = visit_q.dyn.fresh && l2 && (prompt_pos.idx < chip_count_t'(BackSteps));

  // arm phase within the prompt chip
  always_comb begin
    for (int unsigned a = 0; a < NumArms; a++) begin
      arm_phase[a] = arm_offset_t'({1'b0, visit_q.dyn.nco.code_frac});
      if (!search) begin
        arm_phase[a] = arm_phase[a] +
            arm_offset(arm_e'(a), visit_q.ctl.early_spacing, visit_q.ctl.very_early_spacing);
      end
    end
  end

  // chain of generator positions from the base, with the indices formed in parallel
  // The second half of the chain steps on from the registered end of the first half, one stage
  // later, to halve the generator steps in series. The arms take the chain only in the fourth
  // stage, so the split costs no cycle.
  always_comb begin
    gen_pos_t pos;
    gen_pos_t from;
    pos = state_q.base;
    for (int unsigned t = 0; t < ChainLen; t++) begin
      chain[t] = pos;
      chain[t].idx = chip_ahead(state_q.base.idx, param.chip_last, t);
      chain[t].period = state_q.base.period;
      if (t > 0 && chip_wraps_ahead(state_q.base.idx, param.chip_last, t)) begin
        chain[t].period = period_next(state_q.base.period, param.period_last);
      end
      from = (t + 1 == ChainSplit) ? chain_q[t] : chain[t];
      pos = gen_advance(
        from,
        param.l2,
        param.chip_last,
        param.period_last,
        lfsr_poly_i,
        param.cm_reset,
        param.cl_reset
      );
      pos = gen_take(from, pos, param.chip_last, param.cl_take, param.cl_load);
    end
  end

  always_comb begin
    phase_d = phase_q;
    if (start_i) begin
      phase_d = 3'd1;
    end else if (consume_i) begin
      phase_d = PhaseIdle;
    end else if (phase_q == 3'd1 && restart) begin
      phase_d = PhaseJump;
    end else if (phase_q == PhaseJump) begin
      if (jump_finish) begin
        phase_d = 3'd2;
      end
    end else if (phase_q != PhaseIdle && phase_q != PhaseDone) begin
      phase_d = phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseIdle;
    end else begin
      phase_q <= phase_d;
    end
  end

  // cm end state first, then the cl end state when the cl code restarts as well
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jump_req_q <= 1'b0;
      jump_cl_q  <= 1'b0;
    end else if (phase_q == 3'd1 && restart) begin
      jump_req_q <= 1'b1;
      jump_cl_q  <= 1'b0;
    end else if (jump_req_q && jump_ready) begin
      jump_req_q <= 1'b0;
    end else if (phase_q == PhaseJump && jump_done && !jump_cl_q && restart_cl_q) begin
      jump_req_q <= 1'b1;
      jump_cl_q  <= 1'b1;
    end
  end

  hwk_code_jump u_jump (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .jump_row_i    (jump_row_i),
      .req_valid_i   (jump_req_q),
      .req_ready_o   (jump_ready),
      .req_state_i   (jump_cl_q ? param.cl_reset : param.cm_reset),
      .req_count_i   (jump_cl_q ? period_count_t'(CmPeriodsPerCl) : period_count_t'(1)),
      .result_valid_o(jump_done),
      .result_state_o(jump_result)
  );

  assign jump_finish = (phase_q == PhaseJump) && jump_done && (jump_cl_q || !restart_cl_q);
  assign cm_end = jump_cl_q ? cm_end_q : lfsr_step_back(jump_result, lfsr_poly_i);
  assign cl_end = lfsr_step_back(jump_result, lfsr_poly_i);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      visit_q <= visit_i;
    end

    // first stage
    if (phase_q == 3'd1) begin
      derived_q.l2 <= l2;
      derived_q.search <= l2 && search;
      derived_q.rates <= rates;
      derived_q.rate_eff <= rates.carr_rate + (rates.aid_en ? rates.aid_q : carr_rate_t'(0));
      derived_q.code_rate <= rates.code_rate;
      derived_q.code_rate2 <= rates.code_rate << 1;
      derived_q.span <= dist_t'(35'sh1_0000_0000) - dist_t'({rates.code_rate, 1'b0});
      derived_q.aid_r <= aid_r;
      derived_q.chip_last <= chip_last;
      derived_q.period_last <= period_last;
      derived_q.dump_mask <= dump_mask_of(rates.int_len);
      derived_q.taps <= ca_taps(visit_q.ctl.prn);
      derived_q.cl_take <= l2 && visit_q.ctl.cl_take;
      derived_q.snap_valid <= visit_q.snap_valid && !l2;

      frac_carry_q <= frac_sum[32];
      step_neg_q <= step_hit && visit_q.ctl.step.carr_step[31];
      state_q.carr_frac <= frac_sum[31:0];
      state_q.carr_lag <= visit_q.dyn.nco.carr_int;
      state_q.carr_carry <= 1'b0;
      state_q.rem_cur <= visit_q.dyn.nco.aid_rem;
      state_q.rem_mid <= rem_first[AidRemW-1:0];
      state_q.rem_ahead <= rem_second[AidRemW-1:0];
      state_q.aid_carry <= {rem_second[AidRemW], rem_first[AidRemW]};
      state_q.code_frac <= visit_q.dyn.nco.code_frac;
      state_q.code_chip <= visit_q.dyn.nco.code_chip;
      state_q.code_period <= period_start;
      state_q.epoch_pend <= !visit_q.dyn.fresh && visit_q.dyn.code_gen[GenEpochFlag];
      state_q.base <= base_pos;
      restart_first_q <= (prompt_pos.idx == '0);
      restart_cl_q <= (period_start == '0);
      arm_phase_q <= arm_phase;
      for (int unsigned k = 0; k < NumSearchArms; k++) begin
        search_state_q[k] <= visit_q.dyn.fresh ? prompt_pos.state_b :
            visit_q.dyn.code_gen[GenSearch+k*LfsrW+:LfsrW];
      end
    end

    // end states in place of the stepped-back base
    if (phase_q == PhaseJump && jump_done && !jump_cl_q) begin
      cm_end_q <= cm_end;
    end
    if (jump_finish) begin
      state_q.base.state_a <= restart_first_q ? lfsr_step_back(cm_end, lfsr_poly_i) : cm_end;
      if (restart_cl_q) begin
        state_q.base.state_b <= restart_first_q ? lfsr_step_back(cl_end, lfsr_poly_i) : cl_end;
      end
    end

    // second stage
    if (phase_q == 3'd2) begin
      state_q.carr_lag <= state_q.carr_lag + {32{step_neg_q}} + 32'(frac_carry_q);
      for (int unsigned t = 0; t < ChainSplit; t++) begin
        chain_q[t] <= chain[t];
      end
      for (int unsigned a = 0; a < NumArms; a++) begin
        dither_lo_q[a] <= edge_dither(
            chain_at(chain, 3 + int'($signed(arm_phase_q[a][34:32]))).idx, param.l2
        );
        dither_mid_q[a] <= edge_dither(
            chain_at(chain, 4 + int'($signed(arm_phase_q[a][34:32]))).idx, param.l2
        );
        dither_hi_q[a] <= edge_dither(
            chain_at(chain, 5 + int'($signed(arm_phase_q[a][34:32]))).idx, param.l2
        );
      end
    end

    // third stage
    if (phase_q == 3'd3) begin
      for (int unsigned t = ChainSplit; t < ChainLen; t++) begin
        chain_q[t] <= chain[t];
      end
      for (int unsigned a = 0; a < NumArms; a++) begin
        whole_q[a] <= whole[a];
        dither_sel_q[a] <= dither_sel[a];
      end
    end

    // fourth stage
    if (phase_q == 3'd4) begin
      for (int unsigned a = 0; a < NumArms; a++) begin
        state_q.arm[a].remaining <= dist_t'({whole_q[a][1], whole_q[a], ~arm_phase_q[a][31:0]})
                             - dither_sel_q[a];
        state_q.arm[a].pos <= chain_at(chain_q, 3 + int'(shift[a]));
        state_q.arm[a].armed <= 1'b0;
        state_q.arm[a].held <= 1'b0;
        if (param.search && search_slot(a) < NumSearchArms) begin
          state_q.arm[a].pos.state_b <= search_state_q[search_slot(a)%NumSearchArms];
        end
      end
    end

    // fifth stage
    if (phase_q == 3'd5) begin
      for (int unsigned a = 0; a < NumArms; a++) begin
        state_q.arm[a].step <=
            edge_step(state_q.arm[a].pos.idx, param.chip_last, param.l2, param.span);
      end
    end
  end

  // arm chip relative to the prompt, from the dither of its two nearest edges
  always_comb begin
    for (int unsigned a = 0; a < NumArms; a++) begin
      dist_t low;
      dist_t at_lo;
      dist_t at_mid;
      logic  back;
      logic  ahead;
      low = dist_t'({3'b000, arm_phase_q[a][31:0]});
      at_lo = low + dither_lo_q[a];
      at_mid = low + dither_mid_q[a];
      back = (at_lo < 0);
      ahead = at_mid >= dist_t'(35'sh1_0000_0000);
      whole[a] = ahead ? 2'sd1 : (back ? -2'sd1 : 2'sd0);
      dither_sel[a] = ahead ? dither_hi_q[a] : (back ? dither_lo_q[a] : dither_mid_q[a]);
      shift[a] = $signed(arm_phase_q[a][34:32]) + 3'(whole_q[a]);
    end
  end

  assign done_next_o = (phase_d == PhaseDone);
  // visit_q holds still from the first stage until the stream takes the parameters
  always_comb begin
    param = '{
        chan: visit_q.chan,
        gen: visit_q.ctl.gen,
        block: visit_q.block,
        l2: derived_q.l2,
        search: derived_q.search,
        rates: derived_q.rates,
        rate_eff: derived_q.rate_eff,
        code_rate: derived_q.code_rate,
        code_rate2: derived_q.code_rate2,
        span: derived_q.span,
        aid_r: derived_q.aid_r,
        chip_last: derived_q.chip_last,
        period_last: derived_q.period_last,
        dump_mask: derived_q.dump_mask,
        taps: derived_q.taps,
        cm_reset: visit_q.ctl.cm_reset,
        cl_reset: visit_q.ctl.cl_reset,
        cl_load: visit_q.ctl.cl_load,
        cl_take: derived_q.cl_take,
        epoch_valid: visit_q.epoch_valid,
        epoch_offset: visit_q.epoch_offset,
        snap_valid: derived_q.snap_valid,
        snap_offset: visit_q.snap_offset,
        acc: visit_q.dyn.acc
    };
  end

  assign param_o = param;
  assign state_o = state_q;

  `HWK_ASSERT(start_when_idle_a, start_i |-> phase_q == PhaseIdle, clk_i, rst_ni)
  `HWK_ASSERT(consume_when_done_a, consume_i |-> phase_q == PhaseDone, clk_i, rst_ni)
  `HWK_ASSERT(jump_only_l2_a, phase_q == PhaseJump |-> param.l2, clk_i, rst_ni)
  `HWK_ASSERT(code_rate_bound_a, phase_q == 3'd2 |-> param.code_rate <= MaxCodeRate, clk_i, rst_ni)
  `HWK_ASSERT(code_rate_floor_a, phase_q == 3'd2 |-> param.code_rate >= MinCodeRate, clk_i, rst_ni)

endmodule
