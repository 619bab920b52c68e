`include "hwk_assert.svh"

module hwk_lock_handover
  import hwk_pkg::*;
  import hwk_lock_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  ho_cfg_t                    cfg_i,
    input  logic           [      4:0] iq_shift_i,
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
  localparam int unsigned MulLatency = 3;
  localparam logic signed [ScaledW-1:0] ScaledMax = $signed({1'b0, {(ScaledW - 1) {1'b1}}});
  localparam logic signed [ScaledW-1:0] ScaledMin = $signed({1'b1, {(ScaledW - 1) {1'b0}}});
  localparam period_count_t PeriodLast = period_count_t'(CmPeriodsPerCl - 1);
  localparam carr_rate_t HalfCycle = carr_rate_t'(32'h8000_0000);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqLoad,
    SeqSquare,
    SeqRank,
    SeqPlan,
    SeqJump,
    SeqWrite
  } seq_state_e;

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

  function automatic scaled_t scale(logic signed [AccW-1:0] value, logic [4:0] shift);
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
  ho_in_t in_q;
  ho_chan_t st_q;
  l2_index_t index_q;
  logic [PowerW-1:0] metric_q[NumMetrics];
  logic [2:0] issue_q;
  logic [2:0] taken_q;
  logic [MulLatency-1:0] mul_valid_q;
  logic [2:0] mul_index_q[MulLatency];
  logic [1:0] rank_q;
  logic pass_cm_q;
  logic pass_runner_q;
  action_e action_q;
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

  // squares of the four arm sums and the prompt, one pair per cycle
  scaled_t square_in_i;
  scaled_t square_in_q;
  logic signed [2*ScaledW-1:0] square_i;
  logic signed [2*ScaledW-1:0] square_q;
  iq_t square_src;

  always_comb begin
    square_src = in_q.prompt;
    for (int unsigned k = 0; k < NumSearchArms; k++) begin
      if (32'(issue_q) == k) begin
        square_src = in_q.arms[k];
      end
    end
    square_in_i = scale(square_src.i, iq_shift_i);
    square_in_q = scale(square_src.q, iq_shift_i);
  end

  hwk_lock_mul #(
      .AW    (ScaledW),
      .BW    (ScaledW),
      .Slices(4)
  ) u_square_i (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (square_in_i),
      .b_i   (square_in_i),
      .p_o   (square_i)
  );

  hwk_lock_mul #(
      .AW    (ScaledW),
      .BW    (ScaledW),
      .Slices(4)
  ) u_square_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (square_in_q),
      .b_i   (square_in_q),
      .p_o   (square_q)
  );

  // jump unit and the chain of states it produces
  logic jump_valid;
  logic jump_ready;
  lfsr_state_t jump_state;
  period_count_t jump_count;
  logic jump_done;
  lfsr_state_t jump_result;
  logic jump_pending_q;
  lfsr_state_t chain_q[NumSearchArms];
  logic [1:0] chain_len_q;
  logic [1:0] chain_pos_q;
  lfsr_state_t first_state_q;
  period_count_t first_count_q;

  assign jump_valid = (seq_q == SeqJump) && !jump_pending_q;
  assign jump_state = (chain_pos_q == '0) ? first_state_q : chain_q[chain_pos_q-1'b1];
  assign jump_count = (chain_pos_q == '0) ? first_count_q : period_count_t'(1);

  hwk_code_jump u_jump (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .jump_row_i    (jump_row_i),
      .req_valid_i   (jump_valid),
      .req_ready_o   (jump_ready),
      .req_state_i   (jump_state),
      .req_count_i   (jump_count),
      .result_valid_o(jump_done),
      .result_state_o(jump_result)
  );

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

  // action of the dump, from the state before it and the ranked metrics
  action_e action;
  logic verify_last;

  assign verify_last = (32'(st_q.count) == 32'(cfg_i.verify_periods));

  always_comb begin
    action = ActNone;
    unique case (st_q.phase)
      HoIdle: begin
        if (cfg_i.enable && st_q.allowed && (in_q.mode == ModeCm) && lock_good) begin
          action = ActStart;
        end
      end
      HoSearch: begin
        if (!lock_good) begin
          action = ActAbort;
        end else if (32'(st_q.count) < SearchPeriods - 1) begin
          action = ActSearch;
        end else if (32'(st_q.count) == SearchPeriods - 1) begin
          action = ActGap;
        end else begin
          action = ActVerifyStart;
        end
      end
      HoVerify: begin
        if (!lock_good) begin
          action = ActAbort;
        end else if (st_q.count == '0) begin
          action = ActVerify;
        end else if (!(pass_cm_q && pass_runner_q)) begin
          action = st_q.pass ? ActFail : ActStart;
        end else if (verify_last) begin
          action = ActTakeover;
        end else begin
          action = ActVerify;
        end
      end
      HoTakeover: action = ActEnterCl;
      HoTrack: action = (st_q.count == '0) ? ActFirstCl : ActNone;
      default: action = ActNone;
    endcase
  end

  // first request of the chain and its length
  hyp_t verify_start_index;
  logic base_wraps;

  assign verify_start_index = add_periods(st_q.hyp, period_count_t'(VerifyOffset));
  assign base_wraps = (5 * (32'(st_q.count) + 1)) % CmPeriodsPerCl == 0;

  // control
  logic accept;
  logic squares_done;
  logic needs_jump;

  assign needs_jump = action inside {ActStart, ActSearch, ActVerifyStart, ActVerify, ActTakeover};

  assign in_ready_o = (seq_q == SeqIdle) && !clear_valid_i;
  assign accept = in_valid_i && in_ready_o;
  assign squares_done = (taken_q == 3'(NumMetrics));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SeqIdle;
      issue_q <= '0;
      taken_q <= '0;
      mul_valid_q <= '0;
      rank_q <= '0;
      chain_pos_q <= '0;
      jump_pending_q <= 1'b0;
    end else begin
      mul_valid_q <= {
        mul_valid_q[MulLatency-2:0], (seq_q == SeqSquare) && (32'(issue_q) < NumMetrics)
      };
      unique case (seq_q)
        SeqIdle: begin
          if (accept) begin
            seq_q <= (32'(in_i.chan) >= NumL1Channels) ? SeqLoad : SeqWrite;
          end
        end
        SeqLoad: begin
          seq_q   <= SeqSquare;
          issue_q <= '0;
          taken_q <= '0;
        end
        SeqSquare: begin
          if (32'(issue_q) < NumMetrics) begin
            issue_q <= issue_q + 1'b1;
          end
          if (mul_valid_q[MulLatency-1]) begin
            taken_q <= taken_q + 1'b1;
          end
          if (squares_done) begin
            seq_q  <= SeqRank;
            rank_q <= '0;
          end
        end
        SeqRank: begin
          rank_q <= rank_q + 1'b1;
          if (rank_q == 2'(NumSearchArms - 1)) begin
            seq_q <= SeqPlan;
          end
        end
        SeqPlan: begin
          seq_q <= needs_jump ? SeqJump : SeqWrite;
          chain_pos_q <= '0;
          jump_pending_q <= 1'b0;
        end
        SeqJump: begin
          if (jump_valid && jump_ready) begin
            jump_pending_q <= 1'b1;
          end
          if (jump_done) begin
            jump_pending_q <= 1'b0;
            chain_pos_q <= chain_pos_q + 1'b1;
            if (chain_pos_q == chain_len_q) begin
              seq_q <= SeqWrite;
            end
          end
        end
        SeqWrite: begin
          seq_q <= SeqIdle;
        end
        default: seq_q <= SeqIdle;
      endcase
    end
  end

  // dump and state capture
  always_ff @(posedge clk_i) begin
    if (accept) begin
      in_q <= in_i;
      index_q <= l2_index_t'(32'(in_i.chan) - NumL1Channels);
    end
    if (seq_q == SeqSquare && mul_valid_q[MulLatency-1]) begin
      metric_q[mul_index_q[MulLatency-1]] <= $unsigned(square_i) + $unsigned(square_q);
    end
    mul_index_q[0] <= issue_q;
    for (int unsigned k = 1; k < MulLatency; k++) begin
      mul_index_q[k] <= mul_index_q[k-1];
    end
    if (jump_done) begin
      chain_q[chain_pos_q] <= jump_result;
    end
  end

  // state read, then ranking of one arm per cycle and the verification tests
  always_ff @(posedge clk_i) begin
    if (seq_q == SeqLoad) begin
      st_q <= ho_chan_t'(ram_rdata);
    end
    if (seq_q == SeqRank) begin
      if (rank_counts) begin
        if (rank_metric > st_q.best) begin
          st_q.runner <= st_q.best;
          st_q.best <= rank_metric;
          st_q.hyp <= rank_hyp;
        end else if (rank_metric > st_q.runner) begin
          st_q.runner <= rank_metric;
        end
      end
      if (rank_q == '0) begin
        pass_cm_q <= metric_q[0] >= (metric_q[PromptMetric] >> cfg_i.cm_shift);
        pass_runner_q <= (metric_q[0] >> cfg_i.runner_shift) >= st_q.runner;
      end
    end
  end

  // plan of the jumps
  always_ff @(posedge clk_i) begin
    if (seq_q == SeqPlan) begin
      action_q <= action;
      first_state_q <= st_q.reset_state;
      first_count_q <= '0;
      chain_len_q <= '0;
      unique case (action)
        ActStart: begin
          chain_len_q <= 2'd3;
        end
        ActSearch: begin
          chain_len_q <= 2'd3;
          if (!base_wraps) begin
            first_state_q <= st_q.base;
            first_count_q <= period_count_t'(5);
          end
        end
        ActVerifyStart: begin
          first_count_q <= verify_start_index;
        end
        ActVerify, ActTakeover: begin
          if (st_q.verify_index != PeriodLast) begin
            first_state_q <= st_q.verify_state;
            first_count_q <= period_count_t'(1);
          end
        end
        default: ;
      endcase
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
    unique case (action_q)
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
  `HWK_ASSERT(jump_accepted_a, jump_valid |-> jump_ready, clk_i, rst_ni)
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
