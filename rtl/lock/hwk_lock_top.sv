`include "hwk_assert.svh"

module hwk_lock_top
  import hwk_pkg::*;
  import hwk_lock_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_valid_i,
    input  channel_t                clear_chan_i,
    input  chan_mode_e              clear_mode_i,
    input  logic                    clear_hold_i,
    input  lfsr_state_t             clear_cl_reset_i,
    input  lfsr_state_t [LfsrW-1:0] jump_row_i,
    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  lock_in_t                in_i,
    output logic                    out_valid_o,
    output lock_out_t               out_o,
    input  logic                    ho_valid_i,
    output logic                    ho_ready_o,
    input  ho_in_t                  ho_i,
    output logic                    ho_valid_o,
    output ho_out_t                 ho_o,
    input  reg_req_t                reg_req_i,
    output reg_rsp_t                reg_rsp_o
);

  localparam int unsigned Depth = 12;
  localparam int unsigned SampleW = 32;
  localparam logic signed [ScaledW-1:0] ScaledMax = $signed({1'b0, {(ScaledW - 1) {1'b1}}});
  localparam logic signed [ScaledW-1:0] ScaledMin = $signed({1'b1, {(ScaledW - 1) {1'b0}}});

  lock_cfg_t cfg;
  ho_cfg_t ho_cfg;
  ho_status_vec_t ho_status;

  hwk_lock_regs u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_req_i  (reg_req_i),
      .reg_rsp_o  (reg_rsp_o),
      .cfg_o      (cfg),
      .ho_cfg_o   (ho_cfg),
      .ho_status_i(ho_status)
  );

  // cl handover
  hwk_lock_handover u_handover (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (ho_cfg),
      .iq_shift_i      (cfg.iq_shift),
      .jump_row_i      (jump_row_i),
      .clear_valid_i   (clear_valid_i),
      .clear_chan_i    (clear_chan_i),
      .clear_mode_i    (clear_mode_i),
      .clear_hold_i    (clear_hold_i),
      .clear_cl_reset_i(clear_cl_reset_i),
      .in_valid_i      (ho_valid_i),
      .in_ready_o      (ho_ready_o),
      .in_i            (ho_i),
      .out_valid_o     (ho_valid_o),
      .out_o           (ho_o),
      .status_o        (ho_status)
  );

  // input register
  // A dump waits here until no dump or c/n0 computation of its channel is in flight, so
  // in_ready_o comes from flops. The register values are those of the cycle the dump was taken,
  // and a clear of its channel while it waits takes effect before it.
  logic held_valid_q;
  lock_in_t held_q;
  lock_cfg_t held_cfg_q;
  logic ready_q;
  logic take;
  logic issue;

  // stage registers and tags
  pipe_t [Depth:1] pipe_q;
  pipe_t [Depth:1] pipe_d;
  logic [Depth:1] valid_q;
  logic [Depth:1] alive_q;
  logic hit;
  logic engine_hit;

  always_comb begin
    hit = engine_hit;
    for (int unsigned k = 1; k <= Depth; k++) begin
      if (valid_q[k] && pipe_q[k].in.chan == held_q.chan) begin
        hit = 1'b1;
      end
    end
  end

  // the write-back owns the ram port in its cycle
  assign in_ready_o = ready_q && !held_valid_q;
  assign take       = in_valid_i && in_ready_o;
  assign issue      = held_valid_q && !valid_q[Depth] && !hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      held_valid_q <= 1'b0;
      valid_q      <= '0;
      alive_q      <= '0;
    end else begin
      ready_q <= 1'b1;
      if (take) begin
        held_valid_q <= 1'b1;
      end else if (issue) begin
        held_valid_q <= 1'b0;
      end
      valid_q    <= {valid_q[Depth-1:1], issue};
      alive_q[1] <= issue;
      for (int unsigned k = 2; k <= Depth; k++) begin
        alive_q[k] <= alive_q[k-1] && !(clear_valid_i && pipe_q[k-1].in.chan == clear_chan_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_q <= pipe_d;
  end

  // cleared channels read as zero state until their next dump
  logic [NumChannels-1:0] stale_q;
  logic clear_hit;
  logic read_stale;

  assign clear_hit = clear_valid_i && clear_chan_i == held_q.chan;

  always_comb begin
    read_stale = 1'b0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if (held_q.chan == channel_t'(c)) begin
        read_stale = stale_q[c];
      end
    end
  end

  logic [NumChannels-1:0] stale_d;

  always_comb begin
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if (issue && held_q.chan == channel_t'(c)) begin
        stale_d[c] = 1'b0;
      end else if (clear_valid_i && clear_chan_i == channel_t'(c)) begin
        stale_d[c] = 1'b1;
      end else begin
        stale_d[c] = stale_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '1;
    end else begin
      stale_q <= stale_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      held_q     <= in_i;
      held_cfg_q <= cfg;
    end
  end

  // channel state ram
  logic ram_write;
  logic [ChanStateW-1:0] ram_rdata;

  assign ram_write = valid_q[Depth] && alive_q[Depth];

  hwk_ram_sp #(
      .Depth(NumChannels),
      .Width(ChanStateW)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (issue || ram_write),
      .we_i   (ram_write),
      .addr_i (ram_write ? pipe_q[Depth].in.chan : held_q.chan),
      .wdata_i(pipe_q[Depth].st),
      .rdata_o(ram_rdata)
  );

  // c/n0, code lock and low windows per channel
  cn0_t [NumChannels-1:0] cn0_q;
  logic [NumChannels-1:0] code_lock_q;
  low_count_t [NumChannels-1:0] low_count_q;
  logic [NumChannels-1:0] fresh_q;
  cn0_t read_cn0;
  logic read_code_lock;
  low_count_t read_low_count;
  logic engine_start;
  logic engine_done;
  channel_t engine_chan;
  cn0_t engine_cn0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn0_q       <= '0;
      code_lock_q <= '0;
      low_count_q <= '0;
      fresh_q     <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        if (clear_valid_i && clear_chan_i == channel_t'(c)) begin
          cn0_q[c]       <= '0;
          code_lock_q[c] <= 1'b0;
          low_count_q[c] <= '0;
          fresh_q[c]     <= 1'b0;
        end else if (engine_done && engine_chan == channel_t'(c)) begin
          cn0_q[c]   <= engine_cn0;
          fresh_q[c] <= 1'b1;
        end else if (valid_q[1] && pipe_q[1].in.chan == channel_t'(c)) begin
          code_lock_q[c] <= read_code_lock;
          low_count_q[c] <= read_low_count;
          fresh_q[c]     <= 1'b0;
        end
      end
    end
  end

  // a new estimate moves the code lock at the channel's next dump, with that dump's thresholds
  logic read_fresh;
  logic read_low;
  low_count_t low_count_next;

  always_comb begin
    read_cn0 = '0;
    read_code_lock = 1'b0;
    read_low_count = '0;
    read_fresh = 1'b0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if (pipe_q[1].in.chan == channel_t'(c)) begin
        read_cn0 = cn0_q[c];
        read_code_lock = code_lock_q[c];
        read_low_count = low_count_q[c];
        read_fresh = fresh_q[c];
      end
    end
    read_low = read_cn0 < pipe_q[1].cfg.code_off;
    low_count_next = (read_low_count == '1) ? read_low_count : read_low_count + 1'b1;
    if (read_fresh) begin
      read_low_count = read_low ? low_count_next : '0;
      if (read_cn0 >= pipe_q[1].cfg.code_on) begin
        read_code_lock = 1'b1;
      end else if (read_low && low_count_next >= pipe_q[1].cfg.code_count) begin
        read_code_lock = 1'b0;
      end
    end
  end

  assign engine_start = valid_q[Depth-1] && alive_q[Depth-1] && pipe_q[Depth-1].close;

  hwk_lock_cn0 u_cn0 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (engine_start),
      .chan_i      (pipe_q[Depth-1].in.chan),
      .sum2_i      (pipe_q[Depth-1].st.sum2),
      .sum4_i      (pipe_q[Depth-1].st.sum4),
      .span_i      (pipe_q[Depth-1].st.span),
      .win_i       (pipe_q[Depth-1].cfg.cn0_win),
      .kill_valid_i(clear_valid_i),
      .kill_chan_i (clear_chan_i),
      .probe_chan_i(held_q.chan),
      .probe_hit_o (engine_hit),
      .done_o      (engine_done),
      .done_chan_o (engine_chan),
      .cn0_o       (engine_cn0)
  );

  // products, ready in stage 5
  logic signed [2*ScaledW-1:0] square_i;
  logic signed [2*ScaledW-1:0] square_q;
  logic signed [2*ScaledW-1:0] cross_i;
  logic signed [2*ScaledW-1:0] cross_q;

  hwk_lock_mul #(
      .AW    (ScaledW),
      .BW    (ScaledW),
      .Slices(4)
  ) u_square_i (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (pipe_d[3].i_scaled),
      .b_i   (pipe_d[3].i_scaled),
      .p_o   (square_i)
  );

  hwk_lock_mul #(
      .AW    (ScaledW),
      .BW    (ScaledW),
      .Slices(4)
  ) u_square_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (pipe_d[3].q_scaled),
      .b_i   (pipe_d[3].q_scaled),
      .p_o   (square_q)
  );

  hwk_lock_mul #(
      .AW    (ScaledW),
      .BW    (ScaledW),
      .Slices(4)
  ) u_cross_i (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (pipe_d[3].i_scaled),
      .b_i   (pipe_q[2].st.i_prev),
      .p_o   (cross_i)
  );

  hwk_lock_mul #(
      .AW    (ScaledW),
      .BW    (ScaledW),
      .Slices(4)
  ) u_cross_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (pipe_d[3].q_scaled),
      .b_i   (pipe_q[2].st.q_prev),
      .p_o   (cross_q)
  );

  // moment square, ready in stage 9
  logic signed [2*MomentW+1:0] moment_sq;

  hwk_lock_mul #(
      .AW(MomentW + 1),
      .BW(MomentW + 1)
  ) u_moment_sq (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, MomentW'(pipe_q[6].power >> MomentShift)})),
      .b_i   ($signed({1'b0, MomentW'(pipe_q[6].power >> MomentShift)})),
      .p_o   (moment_sq)
  );

  // threshold of the phase-lock test, ready in stage 10
  logic signed [PowerW+9:0] pli_limit;

  hwk_lock_mul #(
      .AW(9),
      .BW(PowerW + 1)
  ) u_pli_limit (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   ($signed({1'b0, pipe_q[7].cfg.pli_frac})),
      .b_i   ($signed({1'b0, pipe_d[8].st.pow_filt})),
      .p_o   (pli_limit)
  );

  // bit-sync histogram, ready in stage 10
  bin_t [NumBins-1:0] hist;
  logic [TotalW-1:0] total;
  logic declare;
  bin_index_t best;

  hwk_lock_hist u_hist (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .hist_i   (pipe_q[6].st.hist),
      .total_i  (pipe_q[6].st.total),
      .change_i (pipe_q[6].eligible && pipe_q[6].dot_negative),
      .bin_i    (bin_index_t'(pipe_q[6].st.period_prev)),
      .test_i   (pipe_q[6].eligible),
      .min_i    (pipe_q[6].cfg.bs_min),
      .margin_i (pipe_q[6].cfg.bs_margin),
      .hist_o   (hist),
      .total_o  (total),
      .declare_o(declare),
      .best_o   (best)
  );

  // stage logic
  logic [SampleW-1:0] sample;
  logic signed [AccW-1:0] shifted_i;
  logic signed [AccW-1:0] shifted_q;
  period_count_t period_next;
  logic [DiscW:0] step_size;
  logic signed [PowerW:0] dot;
  logic [CountW-1:0] count_next;
  logic [RunW-1:0] run_next;
  logic [RunW-1:0] loss_next;
  lock_state_e state_next;
  logic loss_slip;
  logic handover_slip;
  logic [Sum4W-32:0] sum4_high;

  always_comb begin
    pipe_d              = pipe_q;

    // accept
    pipe_d[1]           = '0;
    pipe_d[1].in        = held_q;
    pipe_d[1].cfg       = held_cfg_q;
    pipe_d[1].zero      = read_stale || clear_hit;

    // state read
    pipe_d[2]           = pipe_q[1];
    pipe_d[2].st        = pipe_q[1].zero ? '0 : chan_state_t'(ram_rdata);
    pipe_d[2].code_lock = read_code_lock;
    pipe_d[2].cn0       = read_cn0;

    // scaling, phase step, interval and bit-sync eligibility
    pipe_d[3]           = pipe_q[2];
    shifted_i           = pipe_q[2].in.prompt.i >>> pipe_q[2].cfg.iq_shift;
    shifted_q           = pipe_q[2].in.prompt.q >>> pipe_q[2].cfg.iq_shift;
    if (shifted_i > AccW'(ScaledMax)) begin
      pipe_d[3].i_scaled = ScaledMax;
    end else if (shifted_i < AccW'(ScaledMin)) begin
      pipe_d[3].i_scaled = ScaledMin;
    end else begin
      pipe_d[3].i_scaled = ScaledW'(shifted_i);
    end
    if (shifted_q > AccW'(ScaledMax)) begin
      pipe_d[3].q_scaled = ScaledMax;
    end else if (shifted_q < AccW'(ScaledMin)) begin
      pipe_d[3].q_scaled = ScaledMin;
    end else begin
      pipe_d[3].q_scaled = ScaledW'(shifted_q);
    end
    pipe_d[3].phase_step = pipe_q[2].in.phase_err - pipe_q[2].st.phase_err_prev;
    sample = {pipe_q[2].in.block[SampleW-OffsetW-1:0], pipe_q[2].in.offset};
    pipe_d[3].interval = sample - pipe_q[2].st.sample_prev;
    period_next = (pipe_q[2].st.period_prev == period_count_t'(NumBins - 1)) ? '0 :
        pipe_q[2].st.period_prev + 1'b1;
    pipe_d[3].eligible = pipe_q[2].in.mode == ModeCa && !pipe_q[2].st.bit_sync &&
        pipe_q[2].code_lock && pipe_q[2].st.started &&
        pipe_q[2].st.period_prev < period_count_t'(NumBins) && pipe_q[2].in.period == period_next;

    // discriminator step
    pipe_d[4] = pipe_q[3];
    step_size = {pipe_q[3].phase_step[DiscW-1], pipe_q[3].phase_step};
    if (pipe_q[3].phase_step[DiscW-1]) begin
      step_size = ~step_size + 1'b1;
    end
    pipe_d[4].step_slip = pipe_q[3].st.state == LockPll && pipe_q[3].st.was_pll &&
        step_size > (DiscW + 1)'(pipe_q[3].cfg.slip_thr);

    pipe_d[5] = pipe_q[4];

    // powers and the dot product
    pipe_d[6] = pipe_q[5];
    pipe_d[6].power = $unsigned(square_i) + $unsigned(square_q);
    pipe_d[6].diff = square_i - square_q;
    dot = (PowerW + 1)'(cross_i) + (PowerW + 1)'(cross_q);
    pipe_d[6].dot_negative = dot[PowerW];

    // filter errors and the window
    pipe_d[7] = pipe_q[6];
    pipe_d[7].diff_err = (PowerW + 1)'(pipe_q[6].diff) - (PowerW + 1)'(pipe_q[6].st.diff_filt);
    pipe_d[7].power_err = $signed({1'b0, pipe_q[6].power}) - $signed({1'b0, pipe_q[6].st.pow_filt});
    pipe_d[7].accumulate = pipe_q[6].st.have_sample;
    pipe_d[7].st.have_sample = 1'b1;
    pipe_d[7].st.sample_prev = {pipe_q[6].in.block[SampleW-OffsetW-1:0], pipe_q[6].in.offset};
    count_next = pipe_q[6].st.count + 1'b1;
    if (pipe_q[6].st.have_sample) begin
      pipe_d[7].st.sum2 = pipe_q[6].st.sum2 + (pipe_q[6].power >> MomentShift);
      pipe_d[7].st.span = pipe_q[6].st.span + pipe_q[6].interval;
      pipe_d[7].st.count = count_next;
      pipe_d[7].close = count_next >= (CountW'(1'b1) << pipe_q[6].cfg.cn0_win);
    end

    // filters
    pipe_d[8] = pipe_q[7];
    pipe_d[8].st.diff_filt = PowerW'((PowerW + 1)'(pipe_q[7].st.diff_filt) +
        (pipe_q[7].diff_err >>> pipe_q[7].cfg.pli_shift));
    pipe_d[8].st.pow_filt = PowerW'($unsigned($signed({1'b0, pipe_q[7].st.pow_filt}) +
                                              (pipe_q[7].power_err >>> pipe_q[7].cfg.pli_shift)));

    pipe_d[9] = pipe_q[8];

    // fourth moment, low word
    pipe_d[10] = pipe_q[9];
    if (pipe_q[9].accumulate) begin
      pipe_d[10].sum4_low = 33'(pipe_q[9].st.sum4[31:0]) + 33'(moment_sq[31:0]);
      pipe_d[10].square_high = moment_sq[42:32];
    end

    // fourth moment, high word, phase-lock test and histogram
    pipe_d[11] = pipe_q[10];
    if (pipe_q[10].accumulate) begin
      sum4_high = (Sum4W - 31)'(pipe_q[10].st.sum4[Sum4W-1:32]) +
          (Sum4W - 31)'(pipe_q[10].square_high) + (Sum4W - 31)'(pipe_q[10].sum4_low[32]);
      pipe_d[11].st.sum4 = {sum4_high[Sum4W-33:0], pipe_q[10].sum4_low[31:0]};
    end else begin
      sum4_high = '0;
    end
    pipe_d[11].phase_lock = $signed({pipe_q[10].st.diff_filt[PowerW-1], pipe_q[10].st.diff_filt,
                                     8'b0}) > $signed({1'b0, pli_limit[PowerW+7:0]});
    pipe_d[11].st.hist = hist;
    pipe_d[11].st.total = total;
    pipe_d[11].declare = declare;
    pipe_d[11].best = best;

    // lock state, slips and the result
    pipe_d[12] = pipe_q[11];
    run_next = pipe_q[11].phase_lock ?
        ((pipe_q[11].st.run == '1) ? pipe_q[11].st.run : pipe_q[11].st.run + 1'b1) : '0;
    loss_next = pipe_q[11].phase_lock ? '0 :
        ((pipe_q[11].st.loss == '1) ? pipe_q[11].st.loss : pipe_q[11].st.loss + 1'b1);
    state_next = pipe_q[11].st.state;
    if (!pipe_q[11].code_lock) begin
      state_next = LockNone;
    end else begin
      case (pipe_q[11].st.state)
        LockNone: state_next = LockFll;
        LockFll:  state_next = (run_next >= pipe_q[11].cfg.pll_on) ? LockPll : LockFll;
        LockPll:  state_next = (loss_next >= pipe_q[11].cfg.pll_off) ? LockFll : LockPll;
        default:  state_next = LockNone;
      endcase
    end
    loss_slip = pipe_q[11].st.state == LockPll && state_next != LockPll;
    handover_slip = pipe_q[11].st.started && pipe_q[11].st.mode_prev != ModeCl &&
        pipe_q[11].in.mode == ModeCl && pipe_q[11].in.prompt.i[AccW-1];

    pipe_d[12].out.chan = pipe_q[11].in.chan;
    pipe_d[12].out.flags.phase_lock = pipe_q[11].phase_lock;
    pipe_d[12].out.flags.code_lock = pipe_q[11].code_lock;
    pipe_d[12].out.flags.bit_sync = pipe_q[11].st.bit_sync || pipe_q[11].declare;
    pipe_d[12].out.flags.slip = pipe_q[11].step_slip || loss_slip || handover_slip;
    pipe_d[12].out.flags.state = state_next;
    pipe_d[12].out.cn0 = pipe_q[11].cn0;
    pipe_d[12].out.align_valid = pipe_q[11].declare;
    pipe_d[12].out.period_adj = '0;
    pipe_d[12].out.int_len = '0;
    if (pipe_q[11].declare) begin
      pipe_d[12].out.period_adj = (pipe_q[11].best == '0) ? '0 :
          period_count_t'(NumBins) - period_count_t'(pipe_q[11].best);
      pipe_d[12].out.int_len = pipe_q[11].cfg.bs_int_len;
    end

    pipe_d[12].st.state = state_next;
    pipe_d[12].st.run = run_next;
    pipe_d[12].st.loss = loss_next;
    pipe_d[12].st.started = 1'b1;
    pipe_d[12].st.mode_prev = pipe_q[11].in.mode;
    pipe_d[12].st.was_pll = pipe_q[11].st.state == LockPll;
    pipe_d[12].st.phase_err_prev = pipe_q[11].in.phase_err;
    pipe_d[12].st.i_prev = pipe_q[11].i_scaled;
    pipe_d[12].st.q_prev = pipe_q[11].q_scaled;
    pipe_d[12].st.period_prev = pipe_q[11].in.period;
    pipe_d[12].st.bit_sync = pipe_q[11].st.bit_sync || pipe_q[11].declare;
    if (pipe_q[11].close || pipe_q[11].declare) begin
      pipe_d[12].st.sum2  = '0;
      pipe_d[12].st.sum4  = '0;
      pipe_d[12].st.span  = '0;
      pipe_d[12].st.count = '0;
    end
    if (pipe_q[11].declare) begin
      pipe_d[12].st.have_sample = 1'b0;
    end
  end

  assign out_valid_o = valid_q[Depth];
  assign out_o       = pipe_q[Depth].out;

  `HWK_ASSERT(in_hold_a, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i), clk_i, rst_ni)
  `HWK_ASSERT(in_chan_range_a, in_valid_i |-> (in_i.chan < channel_t'(NumChannels)), clk_i, rst_ni)
  `HWK_ASSERT(clear_chan_range_a, clear_valid_i |-> (clear_chan_i < channel_t'(NumChannels)),
              clk_i, rst_ni)
  `HWK_ASSERT(ram_port_free_a, !(issue && ram_write), clk_i, rst_ni)
  `HWK_ASSERT(one_result_per_dump_a, issue |-> ##Depth out_valid_o, clk_i, rst_ni)
  `HWK_ASSERT(engine_done_alive_a, engine_done |-> !(clear_valid_i && clear_chan_i == engine_chan),
              clk_i, rst_ni)
  `HWK_ASSERT(moment_square_range_a, valid_q[9] |-> moment_sq[2*MomentW+1:43] == '0, clk_i, rst_ni)
  `HWK_ASSERT(pli_limit_range_a, valid_q[10] |-> pli_limit[PowerW+9:PowerW+8] == '0, clk_i, rst_ni)
  `HWK_ASSERT(sum4_no_overflow_a, valid_q[10] |-> !sum4_high[Sum4W-32], clk_i, rst_ni)
  `HWK_COVER(clear_with_dump_c, issue && clear_hit, clk_i, rst_ni)
  `HWK_COVER(clear_while_held_c, held_valid_q && !issue && clear_hit, clk_i, rst_ni)
  `HWK_COVER(clear_in_flight_c, valid_q[Depth] && !alive_q[Depth], clk_i, rst_ni)
  `HWK_COVER(window_close_c, engine_start, clk_i, rst_ni)
  `HWK_COVER(low_window_held_c, valid_q[1] && read_fresh && read_low && read_code_lock, clk_i,
             rst_ni)
  `HWK_COVER(align_c, out_valid_o && out_o.align_valid, clk_i, rst_ni)
  `HWK_COVER(slip_c, out_valid_o && out_o.flags.slip, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(out_known_a, out_valid_o ? out_o : '0, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ready_known_a, in_ready_o, clk_i, rst_ni)

endmodule
