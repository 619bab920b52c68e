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

  localparam int unsigned SampleW = 32;
  localparam int unsigned MulW = ScaledW + 1;
  localparam int unsigned ProductW = 2 * MulW;
  localparam int unsigned HalfW = PowerW / 2;
  localparam int unsigned MomentHalfW = 11;
  localparam int unsigned MomentTopW = 2 * MomentHalfW + MomentW - 1;
  localparam int unsigned MantHalfW = CnMantW / 2;
  localparam int unsigned LimitW = PowerW + 8;
  localparam slot_t LastSlot = '1;
  localparam logic signed [ScaledW-1:0] ScaledMax = $signed({1'b0, {(ScaledW - 1) {1'b1}}});
  localparam logic signed [ScaledW-1:0] ScaledMin = $signed({1'b1, {(ScaledW - 1) {1'b0}}});

  function automatic scaled_t saturate(logic signed [AccW-1:0] value);
    if (value > AccW'(ScaledMax)) begin
      return ScaledMax;
    end else if (value < AccW'(ScaledMin)) begin
      return ScaledMin;
    end
    return scaled_t'(value);
  endfunction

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
  dump_shift_t ho_shift;

  assign ho_shift = DumpShiftW'(cfg.iq_shift) + DumpShiftW'(cfg.iq_extra_l2);

  hwk_lock_handover u_handover (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (ho_cfg),
      .iq_shift_i      (ho_shift),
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
  // The entry works from the input register and its register values, so the next dump is taken in
  // the last slot of the entry at the earliest. A clear of the channel of a waiting dump takes
  // effect before it.
  logic held_valid_q;
  logic held_busy_q;
  lock_in_t held_q;
  lock_cfg_t held_cfg_q;
  logic ready_q;
  logic take;
  logic issue;
  logic hit;

  // entry slots
  logic active_q;
  slot_t slot_q;
  logic alive_q;
  logic zero_q;
  logic last;
  logic write_back;

  assign in_ready_o = ready_q && !held_valid_q && !held_busy_q;
  assign take       = in_valid_i && in_ready_o;
  assign issue      = held_valid_q && !active_q && !hit;
  assign last       = active_q && slot_q == LastSlot;
  assign write_back = last && alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      held_valid_q <= 1'b0;
      held_busy_q  <= 1'b0;
      active_q     <= 1'b0;
      slot_q       <= '0;
      alive_q      <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (take) begin
        held_valid_q <= 1'b1;
      end else if (issue) begin
        held_valid_q <= 1'b0;
      end
      if (issue) begin
        held_busy_q <= 1'b1;
      end else if (active_q && slot_q == LastSlot - 1'b1) begin
        held_busy_q <= 1'b0;
      end
      if (issue) begin
        active_q <= 1'b1;
        slot_q   <= slot_t'(1);
      end else if (active_q) begin
        active_q <= !last;
        slot_q   <= slot_q + 1'b1;
      end
      if (issue) begin
        alive_q <= 1'b1;
      end else if (clear_valid_i && clear_chan_i == held_q.chan) begin
        alive_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      held_q     <= in_i;
      held_cfg_q <= cfg;
    end
  end

  // cleared channels read as zero state until their next dump
  logic [NumChannels-1:0] stale_q;
  logic [NumChannels-1:0] stale_d;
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
      zero_q  <= 1'b0;
    end else begin
      stale_q <= stale_d;
      if (issue) begin
        zero_q <= read_stale || clear_hit;
      end
    end
  end

  // channel state rams, read in slot 0 and written in slot 15
  // The ram outputs hold the read word until the next read, so the entry works from them directly.
  logic [ChanStateW-1:0] state_rdata;
  logic [CodeStateW-1:0] code_rdata;
  chan_state_t st;
  chan_state_t st_new;
  code_state_t code;
  code_state_t code_new;
  logic code_write_valid;
  logic code_write_ready;
  logic code_write;
  channel_t code_write_chan;
  code_state_t code_estimate;

  hwk_ram_sp #(
      .Depth(NumChannels),
      .Width(ChanStateW)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (issue || write_back),
      .we_i   (write_back),
      .addr_i (held_q.chan),
      .wdata_i(st_new),
      .rdata_o(state_rdata)
  );

  // estimates wait for a slot in which the entry leaves the port free
  assign code_write_ready = !issue && !last;
  assign code_write = code_write_valid && code_write_ready;

  hwk_ram_sp #(
      .Depth(NumChannels),
      .Width(CodeStateW)
  ) u_code_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (issue || write_back || code_write),
      .we_i   (write_back || code_write),
      .addr_i ((issue || last) ? held_q.chan : code_write_chan),
      .wdata_i(write_back ? code_new : code_estimate),
      .rdata_o(code_rdata)
  );

  assign st   = zero_q ? '0 : chan_state_t'(state_rdata);
  assign code = zero_q ? '0 : code_state_t'(code_rdata);

  // a new estimate moves the code lock at the channel's next dump, with that dump's thresholds
  logic code_lock;
  low_count_t low_count;
  logic low;
  low_count_t low_count_next;

  always_comb begin
    code_lock = code.code_lock;
    low_count = code.low_count;
    low = code.cn0 < held_cfg_q.code_off;
    low_count_next = (code.low_count == '1) ? code.low_count : code.low_count + 1'b1;
    if (code.fresh) begin
      low_count = low ? low_count_next : '0;
      if (code.cn0 >= held_cfg_q.code_on) begin
        code_lock = 1'b1;
      end else if (low && low_count_next >= held_cfg_q.code_count) begin
        code_lock = 1'b0;
      end
    end
  end

  // shift per dump length
  dump_shift_t shift;
  scaled_t scaled_i_q;
  scaled_t scaled_q_q;

  always_comb begin
    shift = DumpShiftW'(held_cfg_q.iq_shift);
    if (held_q.mode inside {ModeCm, ModeClSearch, ModeClVerify, ModeCl}) begin
      shift = shift + DumpShiftW'(held_cfg_q.iq_extra_l2);
    end else if (held_q.mode == ModeCa && st.bit_sync) begin
      shift = shift + DumpShiftW'(held_cfg_q.iq_extra_sync);
    end
  end

  // discriminator step, interval and bit-sync eligibility
  logic [SampleW-1:0] sample;
  logic [SpanW-1:0] interval;
  logic signed [DiscW-1:0] phase_step;
  logic [DiscW:0] step_size;
  logic step_slip;
  period_count_t period_next;
  logic eligible;

  always_comb begin
    sample = {held_q.block[SampleW-OffsetW-1:0], held_q.offset};
    interval = sample - st.sample_prev;
    phase_step = held_q.phase_err - st.phase_err_prev;
    step_size = {phase_step[DiscW-1], phase_step};
    if (phase_step[DiscW-1]) begin
      step_size = ~step_size + 1'b1;
    end
    step_slip = st.state == LockPll && st.was_pll && step_size > (DiscW + 1)'(held_cfg_q.slip_thr);
    period_next = (st.period_prev == period_count_t'(NumBins - 1)) ? '0 : st.period_prev + 1'b1;
    eligible = held_q.mode == ModeCa && !st.bit_sync && code_lock && st.started &&
        st.period_prev < period_count_t'(NumBins) && held_q.period == period_next;
  end

  // shared multiplier
  logic signed [MulW-1:0] mul_a;
  logic signed [MulW-1:0] mul_b;
  logic signed [ProductW-1:0] product;
  logic [PowerW-1:0] power_q;
  logic [MomentW-1:0] moment;
  logic [MomentHalfW-1:0] moment_low;
  logic [MomentHalfW-1:0] moment_high;
  logic [PowerW-1:0] pow_filt_q;
  logic [CnMantW-1:0] mant_q;

  assign moment = MomentW'(power_q >> MomentShift);
  assign moment_low = moment[MomentHalfW-1:0];
  assign moment_high = moment[MomentW-1:MomentHalfW];

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    if (active_q) begin
      unique case (slot_q)
        slot_t'(2): begin
          mul_a = MulW'(scaled_i_q);
          mul_b = MulW'(scaled_i_q);
        end
        slot_t'(3): begin
          mul_a = MulW'(scaled_q_q);
          mul_b = MulW'(scaled_q_q);
        end
        slot_t'(4): begin
          mul_a = MulW'(scaled_i_q);
          mul_b = MulW'(st.i_prev);
        end
        slot_t'(5): begin
          mul_a = MulW'(scaled_q_q);
          mul_b = MulW'(st.q_prev);
        end
        slot_t'(7): begin
          mul_a = $signed(MulW'(moment_high));
          mul_b = $signed(MulW'(moment_high));
        end
        slot_t'(8): begin
          mul_a = $signed(MulW'(moment_high));
          mul_b = $signed(MulW'(moment_low));
        end
        slot_t'(9): begin
          mul_a = $signed(MulW'(pow_filt_q[HalfW-1:0]));
          mul_b = $signed(MulW'(held_cfg_q.pli_frac));
        end
        slot_t'(10): begin
          mul_a = $signed(MulW'(pow_filt_q[PowerW-1:HalfW]));
          mul_b = $signed(MulW'(held_cfg_q.pli_frac));
        end
        slot_t'(11): begin
          mul_a = $signed(MulW'(moment_low));
          mul_b = $signed(MulW'(moment_low));
        end
        slot_t'(12): begin
          mul_a = $signed(MulW'(mant_q[MantHalfW-1:0]));
          mul_b = $signed(MulW'(mant_q[MantHalfW-1:0]));
        end
        slot_t'(13): begin
          mul_a = $signed(MulW'(mant_q[CnMantW-1:MantHalfW]));
          mul_b = $signed(MulW'(mant_q[MantHalfW-1:0]));
        end
        slot_t'(14): begin
          mul_a = $signed(MulW'(mant_q[CnMantW-1:MantHalfW]));
          mul_b = $signed(MulW'(mant_q[CnMantW-1:MantHalfW]));
        end
        default: ;
      endcase
    end
  end

  hwk_lock_mul #(
      .AW    (MulW),
      .BW    (MulW),
      .Slices(4)
  ) u_mul (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (mul_a),
      .b_i   (mul_b),
      .p_o   (product)
  );

  // products, filters and window sums
  logic [PowerW-1:0] square_q;
  logic [PowerW-1:0] cross_q;
  logic dot_negative_q;
  logic signed [PowerW-1:0] diff_q;
  logic signed [PowerW:0] diff_err_q;
  logic signed [PowerW:0] power_err_q;
  logic signed [PowerW-1:0] diff_filt_q;
  logic accumulate;
  logic [CountW-1:0] count_next;
  logic [Sum2W-1:0] sum2_q;
  logic [SpanW-1:0] span_q;
  logic [CountW-1:0] count_q;
  logic close_q;
  logic [CnExpW-1:0] msb;
  logic [CnExpW-1:0] exp;
  logic [CnExpW-1:0] exp_q;
  logic [2*MomentHalfW-1:0] moment_top_q;
  logic [MomentTopW-1:0] moment_part_q;
  logic [32:0] sum4_mid_q;
  logic [32:0] sum4_low_q;
  logic [LimitW-1:0] limit_q;
  logic [Sum4W-32:0] sum4_high;
  logic [Sum4W-1:0] sum4;
  logic phase_lock_q;
  logic signed [PowerW:0] dot;

  assign accumulate = st.have_sample;
  assign count_next = st.count + 1'b1;
  assign dot = (PowerW + 1)'($signed(cross_q)) + (PowerW + 1)'(product);

  always_comb begin
    msb = '0;
    for (int unsigned k = 0; k < Sum2W; k++) begin
      if (sum2_q[k]) begin
        msb = CnExpW'(k);
      end
    end
    exp = (msb > CnExpW'(CnMantW - 1)) ? msb - CnExpW'(CnMantW - 1) : '0;
  end

  // p^2 is summed from ph^2, ph pl and pl^2, and f Pf from the two halves of Pf
  always_ff @(posedge clk_i) begin
    if (active_q) begin
      unique case (slot_q)
        slot_t'(1): begin
          scaled_i_q <= saturate(held_q.prompt.i >>> shift);
          scaled_q_q <= saturate(held_q.prompt.q >>> shift);
        end
        slot_t'(5):  square_q <= PowerW'(product);
        slot_t'(6): begin
          power_q <= square_q + PowerW'(product);
          diff_q  <= $signed(square_q) - PowerW'(product);
        end
        slot_t'(7): begin
          cross_q     <= PowerW'(product);
          diff_err_q  <= (PowerW + 1)'(diff_q) - (PowerW + 1)'(st.diff_filt);
          power_err_q <= $signed({1'b0, power_q}) - $signed({1'b0, st.pow_filt});
          sum2_q      <= accumulate ? st.sum2 + Sum2W'(moment) : st.sum2;
          span_q      <= accumulate ? st.span + interval : st.span;
          count_q     <= accumulate ? count_next : st.count;
          close_q     <= accumulate && count_next >= (CountW'(1'b1) << held_cfg_q.cn0_win);
        end
        slot_t'(8): begin
          dot_negative_q <= dot[PowerW];
          diff_filt_q <= PowerW'((PowerW + 1)'(st.diff_filt) + (diff_err_q >>> held_cfg_q.pli_shift));
          pow_filt_q <= PowerW'($unsigned(
              $signed({1'b0, st.pow_filt}) + (power_err_q >>> held_cfg_q.pli_shift)
          ));
          exp_q <= exp;
          mant_q <= CnMantW'(sum2_q >> exp);
        end
        slot_t'(10): moment_top_q <= (2 * MomentHalfW)'(product);
        slot_t'(11): begin
          moment_part_q <= (MomentTopW'(moment_top_q) << (2 * MomentHalfW)) +
              (MomentTopW'(product) << (MomentHalfW + 1));
        end
        slot_t'(12): begin
          limit_q    <= LimitW'(product);
          sum4_mid_q <= 33'(st.sum4[31:0]) + 33'(moment_part_q[31:0]);
        end
        slot_t'(13): limit_q <= limit_q + (LimitW'(product) << HalfW);
        slot_t'(14): begin
          phase_lock_q <= $signed(
              {diff_filt_q[PowerW-1], diff_filt_q, 8'b0}
          ) > $signed(
              {1'b0, limit_q}
          );
          sum4_low_q <= 33'(sum4_mid_q[31:0]) + 33'(product);
        end
        default:     ;
      endcase
    end
  end

  assign sum4_high = accumulate ? (Sum4W - 31)'(st.sum4[Sum4W-1:32]) +
      (Sum4W - 31)'(moment_part_q[MomentTopW-1:32]) + (Sum4W - 31)'(sum4_mid_q[32]) +
      (Sum4W - 31)'(sum4_low_q[32]) : (Sum4W - 31)'(st.sum4[Sum4W-1:32]);
  assign sum4 = accumulate ? {sum4_high[Sum4W-33:0], sum4_low_q[31:0]} : st.sum4;


  // bit-sync histogram, ranked four bins per slot
  logic change;
  bin_t [NumBins-1:0] hist;
  logic [TotalW-1:0] total;
  logic declare_q;
  bin_index_t best_q;
  logic eligible_q;

  // the eligibility is taken from slot 2 on, like the bins, to keep the ram out of the ranking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= 1'b0;
    end else begin
      eligible_q <= eligible;
    end
  end

  assign change = eligible_q && dot_negative_q;

  hwk_lock_hist u_hist (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .active_i (active_q),
      .slot_i   (slot_q),
      .hist_i   (st.hist),
      .total_i  (st.total),
      .change_i (change),
      .bin_i    (bin_index_t'(st.period_prev)),
      .test_i   (eligible_q),
      .min_i    (held_cfg_q.bs_min),
      .margin_i (held_cfg_q.bs_margin),
      .hist_o   (hist),
      .total_o  (total),
      .declare_o(declare_q),
      .best_o   (best_q)
  );

  // lock state and the result
  logic [RunW-1:0] run_next;
  logic [RunW-1:0] loss_next;
  lock_state_e state_next;
  logic loss_slip;
  logic handover_slip;
  lock_out_t result;
  logic out_valid_q;
  lock_out_t out_q;

  always_comb begin
    run_next   = phase_lock_q ? ((st.run == '1) ? st.run : st.run + 1'b1) : '0;
    loss_next  = phase_lock_q ? '0 : ((st.loss == '1) ? st.loss : st.loss + 1'b1);
    state_next = st.state;
    if (!code_lock) begin
      state_next = LockNone;
    end else begin
      case (st.state)
        LockNone: state_next = LockFll;
        LockFll:  state_next = (run_next >= held_cfg_q.pll_on) ? LockPll : LockFll;
        LockPll:  state_next = (loss_next >= held_cfg_q.pll_off) ? LockFll : LockPll;
        default:  state_next = LockNone;
      endcase
    end
    loss_slip = st.state == LockPll && state_next != LockPll;
    handover_slip = st.started && st.mode_prev != ModeCl && held_q.mode == ModeCl &&
        held_q.prompt.i[AccW-1];

    result = '0;
    result.chan = held_q.chan;
    result.flags.phase_lock = phase_lock_q;
    result.flags.code_lock = code_lock;
    result.flags.bit_sync = st.bit_sync || declare_q;
    result.flags.slip = step_slip || loss_slip || handover_slip;
    result.flags.state = state_next;
    result.cn0 = code.cn0;
    result.align_valid = declare_q;
    if (declare_q) begin
      result.period_adj = (best_q == '0) ? '0 : period_count_t'(NumBins) - period_count_t'(best_q);
      result.int_len = held_cfg_q.bs_int_len;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last) begin
      out_q <= result;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o       = out_q;

  // state written back
  always_comb begin
    st_new = st;
    st_new.hist = hist;
    st_new.total = total;
    st_new.bit_sync = st.bit_sync || declare_q;
    st_new.have_sample = !declare_q;
    st_new.sample_prev = sample;
    st_new.sum2 = sum2_q;
    st_new.sum4 = sum4;
    st_new.span = span_q;
    st_new.count = count_q;
    if (close_q || declare_q) begin
      st_new.sum2  = '0;
      st_new.sum4  = '0;
      st_new.span  = '0;
      st_new.count = '0;
    end
    st_new.diff_filt = diff_filt_q;
    st_new.pow_filt = pow_filt_q;
    st_new.state = state_next;
    st_new.run = run_next;
    st_new.loss = loss_next;
    st_new.started = 1'b1;
    st_new.mode_prev = held_q.mode;
    st_new.was_pll = st.state == LockPll;
    st_new.phase_err_prev = held_q.phase_err;
    st_new.i_prev = scaled_i_q;
    st_new.q_prev = scaled_q_q;
    st_new.period_prev = held_q.period;

    code_new = code;
    code_new.code_lock = code_lock;
    code_new.low_count = low_count;
    code_new.fresh = 1'b0;
  end

  // c/n0 of a closed window
  hwk_lock_cn0 u_cn0 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (write_back && close_q),
      .chan_i       (held_q.chan),
      .sum4_i       (sum4),
      .mant_i       (mant_q),
      .exp_i        (exp_q),
      .win_i        (held_cfg_q.cn0_win),
      .span_i       (span_q),
      .code_lock_i  (code_lock),
      .low_count_i  (low_count),
      .product_i    (CnPartW'(product)),
      .kill_valid_i (clear_valid_i),
      .kill_chan_i  (clear_chan_i),
      .probe_chan_i (held_q.chan),
      .probe_hit_o  (hit),
      .write_valid_o(code_write_valid),
      .write_ready_i(code_write_ready),
      .write_chan_o (code_write_chan),
      .write_o      (code_estimate)
  );

  `HWK_ASSERT(in_hold_a, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i), clk_i, rst_ni)
  `HWK_ASSERT(in_chan_range_a, in_valid_i |-> (in_i.chan < channel_t'(NumChannels)), clk_i, rst_ni)
  `HWK_ASSERT(clear_chan_range_a, clear_valid_i |-> (clear_chan_i < channel_t'(NumChannels)),
              clk_i, rst_ni)
  `HWK_ASSERT(one_entry_a, issue |-> !active_q, clk_i, rst_ni)
  `HWK_ASSERT(one_result_per_dump_a, issue |-> ##16 out_valid_o, clk_i, rst_ni)
  `HWK_ASSERT(held_stable_a, active_q && !last |=> $stable(held_q) && $stable(held_cfg_q), clk_i,
              rst_ni)
  `HWK_ASSERT(moment_range_a, active_q && slot_q == slot_t'(7) |-> moment <= MomentW'(1 << 21),
              clk_i, rst_ni)
  `HWK_ASSERT(sum4_no_overflow_a, write_back |-> !sum4_high[Sum4W-32], clk_i, rst_ni)
  `HWK_COVER(clear_with_dump_c, issue && clear_hit, clk_i, rst_ni)
  `HWK_COVER(clear_while_held_c, held_valid_q && !issue && clear_hit, clk_i, rst_ni)
  `HWK_COVER(clear_in_flight_c, last && !alive_q, clk_i, rst_ni)
  `HWK_COVER(window_close_c, write_back && close_q, clk_i, rst_ni)
  `HWK_COVER(estimate_waits_c, code_write_valid && !code_write_ready, clk_i, rst_ni)
  `HWK_COVER(dump_waits_c, held_valid_q && !active_q && hit, clk_i, rst_ni)
  `HWK_COVER(low_window_held_c, last && code.fresh && low && code_lock, clk_i, rst_ni)
  `HWK_COVER(align_c, out_valid_o && out_o.align_valid, clk_i, rst_ni)
  `HWK_COVER(slip_c, out_valid_o && out_o.flags.slip, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(out_known_a, out_valid_o ? out_o : '0, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ready_known_a, in_ready_o, clk_i, rst_ni)

endmodule
