`include "hwk_assert.svh"

module hwk_lock_handover
  import hwk_pkg::*;
  import hwk_lock_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ho_cfg_t                    cfg_i,
    input  dump_shift_t                iq_shift_i,
    input  lfsr_state_t    [LfsrW-1:0] jump_row_i,
    input  logic                       clear_valid_i,
    input  channel_t                   clear_chan_i,
    input  chan_mode_e                 clear_mode_i,
    input  logic                       clear_hold_i,
    input  lfsr_state_t                clear_cl_reset_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  ho_in_t                     in_i,
    output logic                       out_valid_o,
    output ho_out_t                    out_o,
    output ho_status_vec_t             status_o
);

  localparam int unsigned NumMetrics = NumSearchArms + 1;
  localparam int unsigned PromptMetric = NumSearchArms;
  localparam int unsigned NumSquares = 2 * NumMetrics;
  localparam int unsigned MulLatency = 3;
  localparam logic signed [ScaledW-1:0] ScaledMax = $signed({1'b0, {(ScaledW - 1) {1'b1}}});
  localparam logic signed [ScaledW-1:0] ScaledMin = $signed({1'b1, {(ScaledW - 1) {1'b0}}});
  localparam period_count_t PeriodLast = period_count_t'(CmPeriodsPerCl - 1);
  localparam carr_rate_t HalfCycle = carr_rate_t'(32'h8000_0000);
  localparam slot_t FirstSquareSlot = slot_t'(1);
  localparam slot_t PlanSlot = slot_t'(2);
  localparam slot_t DecideSlot = slot_t'(14);

  typedef enum logic [1:0] {
    SeqIdle,
    SeqWork,
    SeqWrite
  } seq_state_e;

  typedef enum logic [2:0] {
    ChainNone,
    ChainStart,
    ChainSearch,
    ChainVerifyStart,
    ChainVerify
  } chain_e;

  typedef enum logic [3:0] {
    ActNone,
    ActStart,
    ActSearch,
    ActGap,
    ActVerifyStart,
    ActVerify,
    ActTakeover,
    ActEnterCl,
    ActFirstCl,
    ActFail,
    ActAbort
  } action_e;

  function automatic scaled_t scale(logic signed [AccW-1:0] value, dump_shift_t shift);
    logic signed [AccW-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > AccW'(ScaledMax)) begin
      return ScaledMax;
    end else if (shifted < AccW'(ScaledMin)) begin
      return ScaledMin;
    end
    return scaled_t'(shifted);
  endfunction

  function automatic period_count_t next_period(period_count_t period);
    return (period == PeriodLast) ? '0 : period + 1'b1;
  endfunction

  function automatic period_count_t add_periods(period_count_t a, period_count_t b);
    logic [PeriodW:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > {1'b0, PeriodLast}) ? period_count_t'(sum - (PeriodW + 1)'(CmPeriodsPerCl)) :
        period_count_t'(sum);
  endfunction

  seq_state_e seq_q;
  slot_t slot_q;
  ho_in_t in_q;
  ho_chan_t st_q;
  l2_index_t index_q;
  logic [PowerW-1:0] metric_q[NumMetrics];
  logic [MulLatency-1:0] mul_valid_q;
  logic [3:0] mul_index_q[MulLatency];
  logic [PowerW-1:0] partial_q;
  logic rank_valid_q;
  logic [1:0] rank_q;
  period_count_t epoch_period;

  assign epoch_period = next_period(in_q.period);

  // state ram, written by clears and by the last step of a dump
  logic ram_en;
  logic ram_we;
  l2_index_t ram_addr;
  ho_chan_t ram_wdata;
  logic [HoChanW-1:0] ram_rdata;
  ho_chan_t st_new;
  logic clear_l2;
  ho_chan_t clear_state;

  assign clear_l2 = clear_valid_i && (32'(clear_chan_i) >= NumL1Channels);

  always_comb begin
    clear_state = '0;
    clear_state.allowed = (clear_mode_i == ModeCm) && !clear_hold_i;
    clear_state.reset_state = clear_cl_reset_i;
  end

  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = index_q;
    ram_wdata = st_new;
    if (clear_l2) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
      ram_addr = l2_index_t'(32'(clear_chan_i) - NumL1Channels);
      ram_wdata = clear_state;
    end else if (seq_q == SeqWrite && 32'(in_q.chan) >= NumL1Channels) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end else if (seq_q == SeqIdle && in_valid_i && 32'(in_i.chan) >= NumL1Channels) begin
      ram_en   = 1'b1;
      ram_addr = l2_index_t'(32'(in_i.chan) - NumL1Channels);
    end
  end

  hwk_ram_sp #(
      .Depth(NumL2Channels),
      .Width(HoChanW)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // squares of the four arm sums and the prompt, I then Q, in slots 1 to 10
  scaled_t square_in;
  logic signed [2*ScaledW-1:0] square;
  iq_t square_src;
  logic [3:0] issue;
  logic issue_valid;
  logic [3:0] square_index;

  assign issue = 4'(slot_q - FirstSquareSlot);
  assign issue_valid = seq_q == SeqWork && slot_q >= FirstSquareSlot && 32'(issue) < NumSquares;

  always_comb begin
    square_src = in_q.prompt;
    for (int unsigned k = 0; k < NumSearchArms; k++) begin
      if (32'(issue >> 1) == k) begin
        square_src = in_q.arms[k];
      end
    end
    square_in = scale(issue[0] ? square_src.q : square_src.i, iq_shift_i);
  end

  hwk_lock_mul #(
      .AW    (ScaledW),
      .BW    (ScaledW),
      .Slices(4)
  ) u_square (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (square_in),
      .b_i   (square_in),
      .p_o   (square)
  );

  assign square_index = mul_index_q[MulLatency-1];

  // jump steps, one matrix-vector product per cycle
  lfsr_state_t chain_q[NumSearchArms];
  lfsr_state_t step_state_q;
  period_count_t step_count_q;
  logic [1:0] step_pos_q;
  logic [1:0] step_len_q;
  logic stepping_q;
  lfsr_state_t step_product;

  always_comb begin
    for (int unsigned r = 0; r < LfsrW; r++) begin
      step_product[r] = ^(jump_row_i[r] & step_state_q);
    end
  end

  // a dump that ends the pass on a loss of lock is not ranked
  logic lock_good;

  assign lock_good = in_q.code_lock && (in_q.state == LockPll);

  // ranking inputs of the current arm
  hyp_t rank_hyp;
  logic rank_counts;
  logic [PowerW-1:0] rank_metric;

  assign rank_hyp = hyp_t'(4 * (32'(st_q.count) - 1) + 32'(rank_q));
  assign rank_counts = (st_q.phase == HoSearch) && (st_q.count != '0) && lock_good
      && (32'(rank_hyp) < CmPeriodsPerCl);
  assign rank_metric = metric_q[3'(rank_q)];

  // action of the dump, from the state before it and the verification tests
  function automatic action_e decide(ho_phase_e phase, logic second_pass, logic allowed,
                                     logic [HoCountW-1:0] count, logic start_mode, logic enable,
                                     logic [HoShiftW-1:0] periods, logic good, logic pass);
    action_e action;
    action = ActNone;
    unique case (phase)
      HoIdle: begin
        if (enable && allowed && start_mode && good) begin
          action = ActStart;
        end
      end
      HoSearch: begin
        if (!good) begin
          action = ActAbort;
        end else if (32'(count) < SearchPeriods - 1) begin
          action = ActSearch;
        end else if (32'(count) == SearchPeriods - 1) begin
          action = ActGap;
        end else begin
          action = ActVerifyStart;
        end
      end
      HoVerify: begin
        if (!good) begin
          action = ActAbort;
        end else if (count == '0) begin
          action = ActVerify;
        end else if (!pass) begin
          action = second_pass ? ActFail : ActStart;
        end else if (32'(count) == 32'(periods)) begin
          action = ActTakeover;
        end else begin
          action = ActVerify;
        end
      end
      HoTakeover: action = ActEnterCl;
      HoTrack: action = (count == '0) ? ActFirstCl : ActNone;
      default: action = ActNone;
    endcase
    return action;
  endfunction

  function automatic chain_e chain_of(action_e action);
    unique case (action)
      ActStart: return ChainStart;
      ActSearch: return ChainSearch;
      ActVerifyStart: return ChainVerifyStart;
      ActVerify, ActTakeover: return ChainVerify;
      default: return ChainNone;
    endcase
  endfunction

  // The chain is planned in slot 2 as if the verification passes, and planned again once the
  // tests are known when it does not fit. The start of a verification waits for the ranking.
  logic pass;
  action_e early;
  action_e action;
  chain_e early_chain;
  chain_e planned_q;

  assign pass = (metric_q[0] >= (metric_q[PromptMetric] >> cfg_i.cm_shift))
      && ((metric_q[0] >> cfg_i.runner_shift) >= st_q.runner);
  assign early = decide(
      st_q.phase,
      st_q.pass,
      st_q.allowed,
      st_q.count,
      in_q.mode == ModeCm,
      cfg_i.enable,
      cfg_i.verify_periods,
      lock_good,
      1'b1
  );
  assign action = decide(
      st_q.phase,
      st_q.pass,
      st_q.allowed,
      st_q.count,
      in_q.mode == ModeCm,
      cfg_i.enable,
      cfg_i.verify_periods,
      lock_good,
      pass
  );
  assign early_chain = (chain_of(early) == ChainVerifyStart) ? ChainNone : chain_of(early);

  // first state of the chain, its count of steps and its length
  localparam int unsigned BaseWrapCounts = CmPeriodsPerCl / 5;

  hyp_t verify_start_index;
  logic base_wraps;
  logic ready;
  logic replan;
  lfsr_state_t first_state;
  period_count_t first_count;
  logic [1:0] chain_len;
  chain_e plan;

  assign verify_start_index = add_periods(st_q.hyp, period_count_t'(VerifyOffset));

  // the search base moves five periods a count and returns to period 0 every 15 counts
  always_comb begin
    base_wraps = 1'b0;
    for (int unsigned k = BaseWrapCounts; k <= 2 ** HoCountW; k += BaseWrapCounts) begin
      base_wraps |= 32'(st_q.count) == k - 1;
    end
  end

  assign ready  = seq_q == SeqWork && slot_q >= DecideSlot && !stepping_q;
  assign replan = chain_of(action) != ChainNone && chain_of(action) != planned_q;
  assign plan   = (slot_q == PlanSlot) ? early_chain : chain_of(action);

  always_comb begin
    first_state = st_q.reset_state;
    first_count = '0;
    chain_len   = '0;
    unique case (plan)
      ChainStart: chain_len = 2'd3;
      ChainSearch: begin
        chain_len = 2'd3;
        if (!base_wraps) begin
          first_state = st_q.base;
          first_count = period_count_t'(5);
        end
      end
      ChainVerifyStart: first_count = verify_start_index;
      ChainVerify: begin
        if (st_q.verify_index != PeriodLast) begin
          first_state = st_q.verify_state;
          first_count = period_count_t'(1);
        end
      end
      default: ;
    endcase
  end

  // control
  logic accept;
  logic metric_done;

  assign in_ready_o = (seq_q == SeqIdle) && !clear_valid_i;
  assign accept = in_valid_i && in_ready_o;
  assign metric_done = mul_valid_q[MulLatency-1] && square_index[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SeqIdle;
      slot_q <= '0;
      mul_valid_q <= '0;
      rank_valid_q <= 1'b0;
      rank_q <= '0;
      stepping_q <= 1'b0;
      planned_q <= ChainNone;
    end else begin
      mul_valid_q  <= {mul_valid_q[MulLatency-2:0], issue_valid};
      rank_valid_q <= metric_done && (32'(square_index >> 1) < NumSearchArms);
      rank_q       <= 2'(square_index >> 1);
      if (seq_q == SeqWork && slot_q != '1) begin
        slot_q <= slot_q + 1'b1;
      end
      unique case (seq_q)
        SeqIdle: begin
          if (accept) begin
            seq_q  <= (32'(in_i.chan) >= NumL1Channels) ? SeqWork : SeqWrite;
            slot_q <= FirstSquareSlot;
          end
        end
        SeqWork: begin
          if (slot_q == PlanSlot) begin
            planned_q  <= early_chain;
            stepping_q <= early_chain != ChainNone;
          end else if (ready && replan) begin
            planned_q  <= chain_of(action);
            stepping_q <= 1'b1;
          end else if (ready) begin
            seq_q <= SeqWrite;
          end
          if (stepping_q && step_count_q == '0 && step_pos_q == step_len_q) begin
            stepping_q <= 1'b0;
          end
        end
        SeqWrite: begin
          seq_q <= SeqIdle;
        end
        default: seq_q <= SeqIdle;
      endcase
    end
  end

  // steps: the first count of products, then one product per further state of the chain
  always_ff @(posedge clk_i) begin
    if (seq_q == SeqWork && (slot_q == PlanSlot || (ready && replan))) begin
      step_state_q <= first_state;
      step_count_q <= first_count;
      step_pos_q   <= '0;
      step_len_q   <= chain_len;
    end else if (stepping_q) begin
      step_state_q <= step_product;
      if (step_count_q != '0) begin
        step_count_q <= step_count_q - 1'b1;
      end else begin
        chain_q[step_pos_q] <= step_state_q;
        step_pos_q <= step_pos_q + 1'b1;
      end
    end
  end

  // dump and state capture
  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_q <= in_i;
      index_q <= l2_index_t'(32'(in_i.chan) - NumL1Channels);
    end
    if (seq_q == SeqWork && mul_valid_q[MulLatency-1]) begin
      if (square_index[0]) begin
        metric_q[3'(square_index>>1)] <= partial_q + $unsigned(square);
      end else begin
        partial_q <= $unsigned(square);
      end
    end
    mul_index_q[0] <= issue;
    for (int unsigned k = 1; k < MulLatency; k++) begin
      mul_index_q[k] <= mul_index_q[k-1];
    end
  end

  // state read, ranking of each arm as its metric completes, then the verification tests
  // The runner-up only moves in the search state, so the tests see the value of the dump before.
  always_ff @(posedge clk_i) begin
    if (seq_q == SeqWork && slot_q == FirstSquareSlot) begin
      st_q <= ho_chan_t'(ram_rdata);
    end
    if (seq_q == SeqWork && rank_valid_q && rank_counts) begin
      if (rank_metric > st_q.best) begin
        st_q.runner <= st_q.best;
        st_q.best <= rank_metric;
        st_q.hyp <= rank_hyp;
      end else if (rank_metric > st_q.runner) begin
        st_q.runner <= rank_metric;
      end
    end
  end

  // new state and the control-context changes
  ho_out_t  out;
  cl_load_t chain_load;

  always_comb begin
    chain_load = '0;
    chain_load.period = epoch_period;
    for (int unsigned k = 0; k < NumSearchArms; k++) begin
      chain_load.state[k] = chain_q[k];
    end
  end

  always_comb begin
    st_new = st_q;
    out = '0;
    out.chan = in_q.chan;
    unique case (action)
      ActStart: begin
        st_new.phase = HoSearch;
        st_new.pass = (st_q.phase == HoVerify) ? 1'b1 : st_q.pass;
        st_new.count = '0;
        st_new.best = '0;
        st_new.runner = '0;
        st_new.hyp = '0;
        st_new.base = chain_q[0];
        out.mode_valid = 1'b1;
        out.mode = ModeClSearch;
        out.load_valid = 1'b1;
        out.cl_load = chain_load;
        out.cl_load.valid = '1;
      end
      ActSearch: begin
        st_new.count = st_q.count + 1'b1;
        st_new.base = chain_q[0];
        out.load_valid = 1'b1;
        out.cl_load = chain_load;
        out.cl_load.valid = '1;
        if (32'(st_q.count) == SearchPeriods - 2) begin
          out.cl_load.valid = 4'b0111;
          out.cl_load.state[NumSearchArms-1] = '0;
        end
      end
      ActGap: begin
        st_new.count = st_q.count + 1'b1;
        out.load_valid = 1'b1;
        out.cl_load.period = epoch_period;
      end
      ActVerifyStart: begin
        st_new.phase = HoVerify;
        st_new.count = '0;
        st_new.verify_state = chain_q[0];
        st_new.verify_index = verify_start_index;
        out.mode_valid = 1'b1;
        out.mode = ModeClVerify;
        out.load_valid = 1'b1;
        out.cl_load.valid = 4'b0001;
        out.cl_load.period = epoch_period;
        out.cl_load.state[0] = chain_q[0];
      end
      ActVerify: begin
        st_new.count = st_q.count + 1'b1;
        st_new.verify_state = chain_q[0];
        st_new.verify_index = next_period(st_q.verify_index);
        out.load_valid = 1'b1;
        out.cl_load.valid = 4'b0001;
        out.cl_load.period = epoch_period;
        out.cl_load.state[0] = chain_q[0];
      end
      ActTakeover: begin
        st_new.phase = HoTakeover;
        st_new.verify_state = chain_q[0];
        st_new.verify_index = next_period(st_q.verify_index);
        out.load_valid = 1'b1;
        out.take = 1'b1;
        out.cl_load.period = next_period(st_q.verify_index);
        out.cl_load.state[0] = chain_q[0];
        out.step_valid = 1'b1;
        out.period_adj = add_periods(next_period(st_q.verify_index),
                                     period_count_t'(CmPeriodsPerCl) - epoch_period);
      end
      ActEnterCl: begin
        st_new.phase = HoTrack;
        st_new.count = '0;
        out.mode_valid = 1'b1;
        out.mode = ModeCl;
      end
      ActFirstCl: begin
        st_new.count   = 5'd1;
        out.load_valid = 1'b1;
        if (in_q.prompt.i[AccW-1]) begin
          out.step_valid = 1'b1;
          out.carr_step  = HalfCycle;
        end
      end
      ActFail: begin
        st_new.phase = HoFailed;
        out.mode_valid = 1'b1;
        out.mode = ModeCm;
        out.load_valid = 1'b1;
      end
      ActAbort: begin
        st_new.phase = HoIdle;
        out.mode_valid = 1'b1;
        out.mode = ModeCm;
        out.load_valid = 1'b1;
      end
      default: ;
    endcase
    out.status = '{phase: st_new.phase, pass: st_new.pass, hyp: st_new.hyp};
  end

  // status of every l2 channel
  ho_status_vec_t status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      if (seq_q == SeqWrite && 32'(in_q.chan) >= NumL1Channels) begin
        status_q[index_q] <= out.status;
      end
      if (clear_l2) begin
        status_q[l2_index_t'(32'(clear_chan_i)-NumL1Channels)] <= '0;
      end
    end
  end

  assign status_o = status_q;

  // l1 dumps pass with no changes, and the sequencer state is not read for them
  logic in_l2;

  assign in_l2 = (32'(in_q.chan) >= NumL1Channels);

  always_comb begin
    out_o = out;
    if (!in_l2) begin
      out_o = '0;
      out_o.chan = in_q.chan;
    end
  end

  assign out_valid_o = (seq_q == SeqWrite);

  `HWK_ASSERT(in_hold_a, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i), clk_i, rst_ni)
  `HWK_ASSERT(clear_when_idle_a, clear_valid_i |-> (seq_q == SeqIdle), clk_i, rst_ni)
  `HWK_ASSERT(no_write_with_clear_a, !(clear_l2 && seq_q == SeqWrite), clk_i, rst_ni)
  `HWK_ASSERT(chain_done_a, seq_q == SeqWrite |-> !stepping_q, clk_i, rst_ni)
  `HWK_ASSERT(one_decision_a, ready && replan |=> !(ready && replan), clk_i, rst_ni)
  `HWK_COVER(sixteen_cycles_c, seq_q == SeqWork && slot_q == DecideSlot && ready && !replan, clk_i,
             rst_ni)
  `HWK_COVER(replan_c, ready && replan, clk_i, rst_ni)
  `HWK_ASSERT(hypothesis_range_a, out_valid_o && in_l2 |-> 32'(st_new.hyp) < CmPeriodsPerCl, clk_i,
              rst_ni)
  `HWK_ASSERT(load_period_range_a, out_valid_o |-> out_o.cl_load.period <= PeriodLast, clk_i,
              rst_ni)
  `HWK_ASSERT(status_phase_range_a, out_valid_o && in_l2 |-> st_new.phase <= HoFailed, clk_i,
              rst_ni)
  `HWK_COVER(takeover_c, out_valid_o && out_o.take, clk_i, rst_ni)
  `HWK_COVER(half_cycle_c, out_valid_o && out_o.step_valid && out_o.carr_step[31], clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(out_known_a, out_valid_o ? out_o : '0, clk_i, rst_ni)

endmodule
