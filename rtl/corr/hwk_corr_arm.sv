`include "hwk_assert.svh"

module hwk_corr_arm
  import hwk_pkg::*;
  import hwk_code_pkg::*;
  import hwk_corr_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          beat_i,
    input  logic          first_i,
    input  logic          load_i,
    input  arm_state_t    setup_i,
    input  logic          l2_i,
    input  code_rate_t    code_rate_i,
    input  code_rate_t    code_rate2_i,
    input  dist_t         span_i,
    input  chip_count_t   chip_last_i,
    input  period_count_t period_last_i,
    input  ca_taps_t      taps_i,
    input  lfsr_state_t   poly_i,
    input  lfsr_state_t   cm_reset_i,
    input  lfsr_state_t   cl_reset_i,
    input  logic          load_even_i,
    input  logic          load_odd_i,
    input  lfsr_state_t   load_state_i,
    input  logic          take_i,
    input  cl_load_t      take_load_i,
    output replica_t      lane0_o,
    output replica_t      lane1_o,
    output logic          take_even_o,
    output logic          take_odd_o,
    output arm_state_t    next_o,
    output arm_state_t    state_o
);

  dist_t      remaining_q;
  dist_t      step_q;
  gen_pos_t   pos_q;
  arm_state_t source;
  arm_state_t next;
  arm_state_t at_even;
  arm_state_t at_odd;
  arm_state_t before_edge;
  arm_state_t step_first;
  arm_state_t step_second;
  arm_state_t after_step;
  dist_t      after_one;
  dist_t      after_two;
  dist_t      after_edge;
  logic       edge_first;
  logic       edge_any;
  logic       take_stepped;
  logic       take_unstepped;

  // a lagging arm never stays armed past its beat, so armed and held are not stored
  assign source = '{remaining: remaining_q, step: step_q, pos: pos_q, armed: 1'b0, held: 1'b0};

  // edge decisions
  assign after_one = source.remaining - dist_t'({1'b0, code_rate_i});
  assign after_two = source.remaining - dist_t'({1'b0, code_rate2_i});
  assign after_edge = source.remaining + source.step;
  assign edge_first = (after_one < 0);
  assign edge_any = (after_two < 0);

  // a search load lands on the sample of the cm epoch
  function automatic arm_state_t load(arm_state_t arm, logic hit, logic [LfsrW-1:0] state,
                                      chip_count_t chip_last);
    arm_state_t result;
    result = arm;
    if (hit) begin
      result.pos.state_b = state;
      if (arm.pos.idx == chip_last) begin
        result.armed = 1'b1;
        result.held  = arm.pos.state_b[0];
      end
    end
    return result;
  endfunction

  // an armed arm keeps the loaded state through its wrap
  function automatic arm_state_t move(arm_state_t arm, logic l2, chip_count_t chip_last,
                                      period_count_t period_last, lfsr_state_t poly,
                                      lfsr_state_t cm_reset, lfsr_state_t cl_reset);
    arm_state_t result;
    result = arm;
    result.pos = gen_advance(arm.pos, l2, chip_last, period_last, poly, cm_reset, cl_reset);
    result.pos = gen_take(arm.pos, result.pos, chip_last, take_i, take_load_i);
    if (arm.armed && arm.pos.idx == chip_last) begin
      result.pos.state_b = arm.pos.state_b;
      result.armed = 1'b0;
    end
    return result;
  endfunction

  function automatic logic value(arm_state_t arm, logic l2, ca_taps_t taps);
    logic result;
    result = gen_value(arm.pos, l2, taps);
    if (l2 && arm.pos.idx[0] && arm.armed) begin
      result = arm.held;
    end
    return result;
  endfunction

  // sample by sample: load, value, move
  // Both places of the edge are stepped in parallel and the edge decision only
  // selects, so the distance subtract is not in series with the generator step.
  always_comb begin
    at_even = load(source, load_even_i, load_state_i, chip_last_i);
    before_edge = load(at_even, load_odd_i, load_state_i, chip_last_i);
    step_first = move(at_even, l2_i, chip_last_i, period_last_i, poly_i, cm_reset_i, cl_reset_i);
    step_second =
        move(before_edge, l2_i, chip_last_i, period_last_i, poly_i, cm_reset_i, cl_reset_i);
    after_step = load(step_first, load_odd_i, load_state_i, chip_last_i);
    at_odd = edge_first ? after_step : before_edge;
    next = edge_first ? after_step : (edge_any ? step_second : before_edge);
    next.remaining = edge_any ? after_edge : after_two;
    next.step = source.step;
  end

  assign lane0_o.chip = value(at_even, l2_i, taps_i);
  assign lane0_o.slot = l2_i && at_even.pos.idx[0];
  assign lane1_o.chip = value(at_odd, l2_i, taps_i);
  assign lane1_o.slot = l2_i && at_odd.pos.idx[0];

  // still on the last chip of the period before the taken one
  function automatic logic before_take(arm_state_t arm, logic take, cl_load_t take_load,
                                       chip_count_t chip_last, period_count_t period_last);
    return take && arm.pos.idx == chip_last &&
        period_next(arm.pos.period, period_last) == take_load.period;
  endfunction

  // the odd sample selects between flags formed on both places of the edge
  assign take_stepped = before_take(after_step, take_i, take_load_i, chip_last_i, period_last_i);
  assign take_unstepped = before_take(before_edge, take_i, take_load_i, chip_last_i, period_last_i);
  assign take_even_o = before_take(at_even, take_i, take_load_i, chip_last_i, period_last_i);
  assign take_odd_o = edge_first ? take_stepped : take_unstepped;

  // the setup state loads from the last beat of a visit until beat 0
  // The step for the next edge is rebuilt from the chip index one cycle after it moves, except on
  // beat 0, where the setup step loaded before it stays in use.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      step_q <= '0;
      pos_q <= '0;
    end else begin
      if (load_i) begin
        remaining_q <= setup_i.remaining;
        pos_q <= setup_i.pos;
      end else if (beat_i) begin
        remaining_q <= next.remaining;
        pos_q <= next.pos;
      end
      if (load_i) begin
        step_q <= setup_i.step;
      end else if (!(beat_i && first_i)) begin
        step_q <= edge_step(pos_q.idx, chip_last_i, l2_i, span_i);
      end
    end
  end

  assign next_o  = next;
  assign state_o = source;

  // the step register must be current whenever an edge uses it
  `HWK_ASSERT(step_current_a, beat_i && edge_any |-> source.step == edge_step(
                              source.pos.idx, chip_last_i, l2_i, span_i), clk_i, rst_ni)
  // a lagging arm reaches chip 0 within the beat of the load while the code rate is at least 2^27
  `HWK_ASSERT(armed_within_beat_a, beat_i |-> !next.armed, clk_i, rst_ni)
  `HWK_ASSERT(setup_unarmed_a, beat_i && first_i |-> !setup_i.armed && !setup_i.held, clk_i, rst_ni)
  `HWK_ASSERT(dist_positive_a, beat_i |-> !source.remaining[DistW-1], clk_i, rst_ni)
  `HWK_ASSERT(dist_bounded_a, beat_i |-> !next.remaining[DistW-1], clk_i, rst_ni)

endmodule
