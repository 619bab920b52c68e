`include "hwk_assert.svh"

module hwk_lock_cn0
  import hwk_pkg::*;
  import hwk_lock_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  channel_t                  chan_i,
    input  logic        [  Sum4W-1:0] sum4_i,
    input  logic        [CnMantW-1:0] mant_i,
    input  logic        [ CnExpW-1:0] exp_i,
    input  logic        [   WinW-1:0] win_i,
    input  logic        [  SpanW-1:0] span_i,
    input  logic                      code_lock_i,
    input  low_count_t                low_count_i,
    input  logic        [CnPartW-1:0] product_i,
    input  logic                      kill_valid_i,
    input  channel_t                  kill_chan_i,
    input  channel_t                  probe_chan_i,
    output logic                      probe_hit_o,
    output logic                      write_valid_o,
    input  logic                      write_ready_i,
    output channel_t                  write_chan_o,
    output code_state_t               write_o
);

  localparam int unsigned RootW = CnMantW + 1;
  localparam int unsigned DiscrW = 2 * RootW;
  localparam int unsigned RemW = RootW + 3;
  localparam int unsigned HighSteps = 11;
  localparam int unsigned LowSteps = RootW - HighSteps;
  localparam int unsigned LowW = 2 * LowSteps;
  localparam int unsigned SquareW = 2 * CnMantW;
  localparam int unsigned HalfW = CnMantW / 2;
  localparam int unsigned LogDiffW = LogW + 3;
  localparam int unsigned ScaleW = 17;
  localparam int unsigned AccumW = LogDiffW + ScaleW + 1;
  localparam int unsigned DbW = AccumW - 16;
  localparam int unsigned NumTerms = 6;
  localparam logic signed [AccumW-1:0] DbOffset = AccumW'(64'sd1210307627 + 64'sd32768);
  localparam logic [DiscrW-1:0] DiscrMax = '1;
  localparam slot_t LastSlot = '1;
  localparam slot_t WriteSlot = slot_t'(13);

  typedef logic [$clog2(LogDiffW)-1:0] term_shift_t;

  // 49321 = 2^15 + 2^14 + 2^7 + 2^5 + 2^3 + 2^0, added one term per slot
  function automatic term_shift_t term_shift(slot_t slot);
    unique case (slot)
      slot_t'(6):  return term_shift_t'(15);
      slot_t'(7):  return term_shift_t'(14);
      slot_t'(8):  return term_shift_t'(7);
      slot_t'(9):  return term_shift_t'(5);
      slot_t'(10): return term_shift_t'(3);
      default:     return term_shift_t'(0);
    endcase
  endfunction

  typedef struct packed {
    logic [RootW-1:0] root;
    logic [RemW-1:0]  rem;
  } sqrt_t;

  // one bit of the root from the next pair of the radicand
  function automatic sqrt_t sqrt_step(sqrt_t value, logic [1:0] pair);
    sqrt_t result;
    logic [RemW-1:0] rem;
    logic [RemW-1:0] trial;
    rem   = {value.rem[RemW-3:0], pair};
    trial = RemW'({value.root, 2'b01});
    if (rem >= trial) begin
      result.rem  = rem - trial;
      result.root = {value.root[RootW-2:0], 1'b1};
    end else begin
      result.rem  = rem;
      result.root = {value.root[RootW-2:0], 1'b0};
    end
    return result;
  endfunction

  function automatic logic killed(logic valid, channel_t chan, logic kill_valid,
                                  channel_t kill_chan);
    return valid && kill_valid && chan == kill_chan;
  endfunction

  // high root bits: moments, radicand and 11 steps
  logic p1_valid_q;
  slot_t p1_slot_q;
  channel_t p1_chan_q;
  logic [CnMantW-1:0] p1_mant_q;
  logic [CnExpW-1:0] p1_exp_q;
  logic [WinW-1:0] p1_win_q;
  logic [SpanW-1:0] p1_span_q;
  logic p1_code_lock_q;
  low_count_t p1_low_count_q;
  logic [SquareW-1:0] p1_square_q;
  logic [Sum4W-1:0] p1_fourth_q;
  logic [3:0] p1_left_q;
  logic [DiscrW-1:0] p1_twice_q;
  logic [DiscrW-1:0] p1_value_q;
  sqrt_t p1_sqrt_q;
  logic p1_last;
  logic signed [6:0] p1_shift;
  logic [Sum4W+MaxWin-1:0] p1_fourth_wide;

  assign p1_last = p1_valid_q && p1_slot_q == LastSlot;
  assign p1_shift = $signed(7'(p1_win_q)) - $signed(7'({p1_exp_q, 1'b0}));
  assign p1_fourth_wide = (Sum4W + MaxWin)'(p1_fourth_q) << p1_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_slot_q  <= '0;
    end else begin
      if (start_i && !killed(1'b1, chan_i, kill_valid_i, kill_chan_i)) begin
        p1_valid_q <= 1'b1;
      end else if (p1_last || killed(p1_valid_q, p1_chan_q, kill_valid_i, kill_chan_i)) begin
        p1_valid_q <= 1'b0;
      end
      p1_slot_q <= start_i ? slot_t'(0) : p1_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      p1_chan_q      <= chan_i;
      p1_mant_q      <= mant_i;
      p1_exp_q       <= exp_i;
      p1_win_q       <= win_i;
      p1_span_q      <= span_i;
      p1_code_lock_q <= code_lock_i;
      p1_low_count_q <= low_count_i;
      p1_fourth_q    <= sum4_i;
      p1_square_q    <= SquareW'(product_i);
    end else begin
      unique case (p1_slot_q)
        slot_t'(0): begin
          p1_square_q <= p1_square_q + (SquareW'(product_i) << (HalfW + 1));
          if (p1_shift < 0) begin
            p1_fourth_q <= p1_fourth_q >> (-p1_shift);
            p1_left_q   <= '0;
          end else begin
            p1_left_q <= 4'($unsigned(p1_shift));
          end
        end
        slot_t'(1): begin
          p1_twice_q <= DiscrW'({p1_square_q + (SquareW'(product_i) << CnMantW), 1'b0});
          p1_fourth_q <= Sum4W'((p1_fourth_wide > (Sum4W + MaxWin)'(DiscrMax)) ? DiscrMax :
                                DiscrW'(p1_fourth_wide));
        end
        slot_t'(2): begin
          p1_value_q <= (p1_twice_q > DiscrW'(p1_fourth_q)) ? p1_twice_q - DiscrW'(p1_fourth_q) :
              '0;
          p1_sqrt_q <= '0;
        end
        default: begin
          if (p1_slot_q <= slot_t'(2 + HighSteps)) begin
            p1_sqrt_q  <= sqrt_step(p1_sqrt_q, p1_value_q[DiscrW-1-:2]);
            p1_value_q <= p1_value_q << 2;
          end
        end
      endcase
    end
  end

  // low root bits, then the noise term
  logic p2_valid_q;
  slot_t p2_slot_q;
  channel_t p2_chan_q;
  logic [CnMantW-1:0] p2_mant_q;
  logic [WinW-1:0] p2_win_q;
  logic [SpanW-1:0] p2_span_q;
  logic p2_code_lock_q;
  low_count_t p2_low_count_q;
  logic [LowW-1:0] p2_value_q;
  sqrt_t p2_sqrt_q;
  logic [RootW-1:0] p2_noise_q;
  logic p2_zero_q;
  logic p2_full_q;
  logic p2_last;

  assign p2_last = p2_valid_q && p2_slot_q == LastSlot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q <= 1'b0;
      p2_slot_q  <= '0;
    end else begin
      if (p1_last && !killed(1'b1, p1_chan_q, kill_valid_i, kill_chan_i)) begin
        p2_valid_q <= 1'b1;
      end else if (p2_last || killed(p2_valid_q, p2_chan_q, kill_valid_i, kill_chan_i)) begin
        p2_valid_q <= 1'b0;
      end
      p2_slot_q <= p1_last ? slot_t'(0) : p2_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_last) begin
      p2_chan_q      <= p1_chan_q;
      p2_mant_q      <= p1_mant_q;
      p2_win_q       <= p1_win_q;
      p2_span_q      <= p1_span_q;
      p2_code_lock_q <= p1_code_lock_q;
      p2_low_count_q <= p1_low_count_q;
      p2_value_q     <= p1_value_q[DiscrW-1-:LowW];
      p2_sqrt_q      <= p1_sqrt_q;
    end else if (p2_slot_q < slot_t'(LowSteps)) begin
      p2_sqrt_q  <= sqrt_step(p2_sqrt_q, p2_value_q[LowW-1-:2]);
      p2_value_q <= p2_value_q << 2;
    end else if (p2_slot_q == slot_t'(LowSteps)) begin
      p2_noise_q <= RootW'(p2_mant_q) - p2_sqrt_q.root;
      p2_zero_q  <= p2_sqrt_q.root == '0;
      p2_full_q  <= p2_sqrt_q.root >= RootW'(p2_mant_q);
    end
  end

  // logarithms, the scale to 2^-8 dB-Hz and the write
  logic p3_valid_q;
  slot_t p3_slot_q;
  channel_t p3_chan_q;
  logic [WinW-1:0] p3_win_q;
  logic [SpanW-1:0] p3_span_q;
  logic p3_code_lock_q;
  low_count_t p3_low_count_q;
  logic [RootW-1:0] p3_root_q;
  logic [RootW-1:0] p3_noise_q;
  logic p3_zero_q;
  logic p3_full_q;
  logic [LogW-1:0] p3_log_root_q;
  logic signed [LogDiffW-1:0] p3_ratio_q;
  logic signed [LogDiffW-1:0] p3_x_q;
  logic signed [AccumW-1:0] p3_acc_q;
  cn0_t p3_cn0_q;
  logic [SpanW-1:0] log_in;
  logic [LogW-1:0] log_out;
  logic signed [DbW-1:0] db;
  logic write_done;

  assign write_done = write_valid_o && write_ready_i;
  assign db = DbW'(p3_acc_q >>> 16);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
      p3_slot_q  <= '0;
    end else begin
      if (p2_last && !killed(1'b1, p2_chan_q, kill_valid_i, kill_chan_i)) begin
        p3_valid_q <= 1'b1;
      end else if (write_done || killed(p3_valid_q, p3_chan_q, kill_valid_i, kill_chan_i)) begin
        p3_valid_q <= 1'b0;
      end
      if (p2_last) begin
        p3_slot_q <= '0;
      end else if (p3_slot_q != LastSlot) begin
        p3_slot_q <= p3_slot_q + 1'b1;
      end
    end
  end

  always_comb begin
    unique case (p3_slot_q)
      slot_t'(0): log_in = SpanW'(p3_root_q);
      slot_t'(1): log_in = SpanW'(p3_noise_q);
      default:    log_in = p3_span_q;
    endcase
  end

  hwk_lock_log2 #(
      .InW(SpanW)
  ) u_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(log_in),
      .log_o  (log_out)
  );

  always_ff @(posedge clk_i) begin
    if (p2_last) begin
      p3_chan_q      <= p2_chan_q;
      p3_win_q       <= p2_win_q;
      p3_span_q      <= p2_span_q;
      p3_code_lock_q <= p2_code_lock_q;
      p3_low_count_q <= p2_low_count_q;
      p3_root_q      <= p2_sqrt_q.root;
      p3_noise_q     <= p2_noise_q;
      p3_zero_q      <= p2_zero_q;
      p3_full_q      <= p2_full_q;
    end else begin
      unique case (p3_slot_q)
        slot_t'(3): p3_log_root_q <= log_out;
        slot_t'(4): p3_ratio_q <= $signed(LogDiffW'(p3_log_root_q)) - $signed(LogDiffW'(log_out));
        slot_t'(5): begin
          p3_x_q <= p3_ratio_q + $signed(
              LogDiffW'({p3_win_q, 10'b0})
          ) - $signed(
              LogDiffW'(log_out)
          );
          p3_acc_q <= DbOffset;
        end
        slot_t'(12): begin
          if (p3_zero_q) begin
            p3_cn0_q <= '0;
          end else if (p3_full_q) begin
            p3_cn0_q <= '1;
          end else if (db < 0) begin
            p3_cn0_q <= '0;
          end else if (db > $signed(DbW'({Cn0W{1'b1}}))) begin
            p3_cn0_q <= '1;
          end else begin
            p3_cn0_q <= Cn0W'($unsigned(db));
          end
        end
        default: begin
          if (p3_slot_q >= slot_t'(6) && p3_slot_q < slot_t'(6 + NumTerms)) begin
            p3_acc_q <= p3_acc_q + (AccumW'(p3_x_q) <<< term_shift(p3_slot_q));
          end
        end
      endcase
    end
  end

  assign write_valid_o = p3_valid_q && p3_slot_q >= WriteSlot;
  assign write_chan_o = p3_chan_q;
  assign write_o = '{
          cn0: p3_cn0_q,
          code_lock: p3_code_lock_q,
          low_count: p3_low_count_q,
          fresh: 1'b1
      };

  // a dump of a channel waits while its estimate is in flight
  assign probe_hit_o = (p1_valid_q && p1_chan_q == probe_chan_i)
      || (p2_valid_q && p2_chan_q == probe_chan_i) || (p3_valid_q && p3_chan_q == probe_chan_i);

  `HWK_ASSERT(window_range_a, start_i |-> (win_i <= WinW'(MaxWin)), clk_i, rst_ni)
  `HWK_ASSERT(one_job_per_phase_a, start_i |-> !p1_valid_q || p1_last, clk_i, rst_ni)
  `HWK_ASSERT(write_in_time_a, p3_valid_q && p3_slot_q == LastSlot |-> write_done, clk_i, rst_ni)
  `HWK_ASSERT(
      remainder_bound_a,
      p2_valid_q && p2_slot_q == slot_t'(LowSteps) |-> p2_sqrt_q.rem <= RemW'({p2_sqrt_q.root, 1'b0}),
      clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(write_known_a, write_valid_o, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(cn0_known_a, write_valid_o ? write_o : '0, clk_i, rst_ni)

endmodule
