`include "hwk_assert.svh"

module hwk_acq_peak
  import hwk_pkg::*;
  import hwk_acq_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  carr_rate_t                       first_rate_i,
    input  carr_rate_t                       step_i,
    input  logic                             cm_i,
    input  cm_width_t                        cm_width_i,
    input  logic                             sum_valid_i,
    input  logic                             sum_first_i,
    input  logic                             sum_last_i,
    input  word_index_t                      sum_word_i,
    input  bin_t                             sum_bin_i,
    input  logic        [FftLanes-1:0][31:0] sum_i,
    input  logic                             pass_valid_i,
    input  logic                             pass_first_i,
    input  logic                             pass_last_i,
    input  logic                             pass_flush_i,
    input  word_index_t                      pass_word_i,
    input  logic        [FftLanes-1:0][31:0] pass_i,
    output logic                             done_o,
    output bin_result_t                      best_o,
    output carr_rate_t                       best_rate_o
);

  localparam int unsigned PassDelay = 4;
  localparam int unsigned NoiseLowW = 32;
  localparam int unsigned NoiseHighW = 11;
  localparam int unsigned ChipLags = 2;

  typedef logic [31:0] power_t;
  typedef logic [1:0] lane_t;

  typedef struct packed {
    logic        valid;
    logic        first;
    logic        last;
    word_index_t word;
    bin_t        bin;
  } stream_t;

  // a cm search keeps only the window's lags, so the others enter both passes as zero
  function automatic logic in_window(word_index_t word, lane_t lane, logic cm, cm_width_t width);
    lag_t lag;
    lag = {word, lane};
    return !cm || ((lag >> width) == '0);
  endfunction

  logic [FftLanes-1:0][31:0] sum_window;

  always_comb begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      sum_window[l] = in_window(sum_word_i, lane_t'(l), cm_i, cm_width_i) ? sum_i[l] : '0;
    end
  end

  // word maxima and sums
  stream_t s1_q;
  stream_t s2_q;
  power_t [1:0] pair_max_q;
  lane_t [1:0] pair_lane_q;
  logic [1:0][32:0] pair_sum_q;
  power_t word_max_q;
  lag_t word_lag_q;
  logic [33:0] word_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
    end else begin
      s1_q <= '{
          valid: sum_valid_i,
          first: sum_first_i,
          last: sum_last_i,
          word: sum_word_i,
          bin: sum_bin_i
      };
      s2_q <= s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < 2; p++) begin
      if (sum_window[2*p+1] > sum_window[2*p]) begin
        pair_max_q[p]  <= sum_window[2*p+1];
        pair_lane_q[p] <= lane_t'(2 * p + 1);
      end else begin
        pair_max_q[p]  <= sum_window[2*p];
        pair_lane_q[p] <= lane_t'(2 * p);
      end
      pair_sum_q[p] <= {1'b0, sum_window[2*p]} + {1'b0, sum_window[2*p+1]};
    end
    if (pair_max_q[1] > pair_max_q[0]) begin
      word_max_q <= pair_max_q[1];
      word_lag_q <= {s1_q.word, pair_lane_q[1]};
    end else begin
      word_max_q <= pair_max_q[0];
      word_lag_q <= {s1_q.word, pair_lane_q[0]};
    end
    word_sum_q <= {1'b0, pair_sum_q[0]} + {1'b0, pair_sum_q[1]};
  end

  // running peak and split noise sum
  power_t peak_q;
  lag_t lag_q;
  logic [NoiseLowW-1:0] noise_low_q;
  logic [NoiseHighW-1:0] noise_high_q;
  logic noise_carry_q;
  logic s3_last_q;
  bin_t s3_bin_q;
  bin_result_t ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_q <= '0;
      lag_q <= '0;
      noise_low_q <= '0;
      noise_high_q <= '0;
      noise_carry_q <= 1'b0;
      s3_last_q <= 1'b0;
      s3_bin_q <= '0;
      ctx_q <= '0;
    end else begin
      s3_last_q <= s2_q.valid && s2_q.last;
      if (s2_q.valid) begin
        logic [NoiseLowW:0] low_sum;
        s3_bin_q <= s2_q.bin;
        if (s2_q.first || word_max_q > peak_q) begin
          peak_q <= word_max_q;
          lag_q  <= word_lag_q;
        end
        low_sum = {1'b0, (s2_q.first ? '0 : noise_low_q)} + {1'b0, word_sum_q[NoiseLowW-1:0]};
        noise_low_q <= low_sum[NoiseLowW-1:0];
        noise_carry_q <= low_sum[NoiseLowW];
        noise_high_q <= (s2_q.first ? '0 : noise_high_q + NoiseHighW'(noise_carry_q))
                      + NoiseHighW'(word_sum_q[33:32]);
      end
      if (s3_last_q) begin
        logic [NoiseHighW-1:0] high;
        logic [NoiseHighW+NoiseLowW-1:0] total;
        high  = noise_high_q + NoiseHighW'(noise_carry_q);
        total = {high, noise_low_q};
        ctx_q.peak <= peak_q;
        ctx_q.lag <= lag_q;
        ctx_q.noise <= 32'(total >> (cm_i ? cm_width_i : cm_width_t'(FftStages)));
        ctx_q.bin <= s3_bin_q;
        ctx_q.second <= '0;
      end
    end
  end

  // second pass over the stored sums, delayed until the first pass has settled
  typedef struct packed {
    logic        valid;
    logic        first;
    logic        last;
    logic        flush;
    word_index_t word;
  } pass_side_t;

  pass_side_t [PassDelay-1:0] pass_side_q;
  logic [PassDelay-1:0][FftLanes-1:0][31:0] pass_data_q;
  pass_side_t t1_q;
  pass_side_t t2_q;
  pass_side_t t3_q;
  bin_result_t ctx_pass_q;
  bin_result_t ctx_use;
  bin_result_t ctx_bin_q;
  logic pass_end;
  power_t [FftLanes-1:0] masked_q;
  power_t [1:0] pass_pair_q;
  power_t pass_word_q;
  power_t second_q;
  pass_side_t pass_in;

  assign pass_in  = pass_side_q[PassDelay-1];
  assign ctx_use  = pass_in.first ? ctx_q : ctx_pass_q;
  assign pass_end = pass_in.valid && pass_in.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_side_q <= '0;
      t1_q <= '0;
      t2_q <= '0;
      t3_q <= '0;
      ctx_pass_q <= '0;
      ctx_bin_q <= '0;
    end else begin
      pass_side_q[0] <= '{
          valid: pass_valid_i,
          first: pass_first_i,
          last: pass_last_i,
          flush: pass_flush_i,
          word: pass_word_i
      };
      for (int unsigned k = 1; k < PassDelay; k++) begin
        pass_side_q[k] <= pass_side_q[k-1];
      end
      t1_q <= pass_in;
      t2_q <= t1_q;
      t3_q <= t2_q;
      if (pass_in.valid && pass_in.first) begin
        ctx_pass_q <= ctx_q;
      end
      // With one millisecond per bin the next pass reloads ctx_pass_q before the bin result
      // four cycles on, so the result takes the context held from the pass's last word.
      if (pass_end) begin
        ctx_bin_q <= ctx_use;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pass_data_q[0] <= pass_i;
    for (int unsigned k = 1; k < PassDelay; k++) begin
      pass_data_q[k] <= pass_data_q[k-1];
    end
  end

  // lags within one chip of the peak, circularly, are masked to zero
  lag_t chip_lags;

  assign chip_lags = cm_i ? lag_t'(CmChipLags) : lag_t'(ChipLags);

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      lag_t distance;
      logic near;
      distance = {pass_in.word, lane_t'(l)} - ctx_use.lag;
      near = (distance <= chip_lags) || (distance >= lag_t'(FftPoints) - chip_lags);
      if (near || !in_window(pass_in.word, lane_t'(l), cm_i, cm_width_i)) begin
        masked_q[l] <= '0;
      end else begin
        masked_q[l] <= pass_data_q[PassDelay-1][l];
      end
    end
    for (int unsigned p = 0; p < 2; p++) begin
      pass_pair_q[p] <= (masked_q[2*p+1] > masked_q[2*p]) ? masked_q[2*p+1] : masked_q[2*p];
    end
    pass_word_q <= (pass_pair_q[1] > pass_pair_q[0]) ? pass_pair_q[1] : pass_pair_q[0];
  end

  // second peak, then the bin against the prn's best
  logic bin_done_q;
  logic prn_done_q;
  bin_result_t best_q;
  carr_rate_t best_rate_q;
  carr_rate_t rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= '0;
      bin_done_q <= 1'b0;
      prn_done_q <= 1'b0;
      best_q <= '0;
      best_rate_q <= '0;
      rate_q <= '0;
    end else begin
      if (t3_q.valid) begin
        if (t3_q.first || pass_word_q > second_q) begin
          second_q <= pass_word_q;
        end
      end
      bin_done_q <= t3_q.valid && t3_q.last;
      prn_done_q <= t3_q.valid && t3_q.last && t3_q.flush;
      if (bin_done_q) begin
        carr_rate_t  bin_rate;
        bin_result_t result;
        bin_rate = (ctx_bin_q.bin == '0) ? first_rate_i : rate_q + step_i;
        rate_q <= bin_rate;
        result = ctx_bin_q;
        result.second = second_q;
        if (ctx_bin_q.bin == '0 || ctx_bin_q.peak > best_q.peak) begin
          best_q <= result;
          best_rate_q <= bin_rate;
        end
      end
    end
  end

  logic prn_done_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prn_done_d <= 1'b0;
    end else begin
      prn_done_d <= prn_done_q;
    end
  end

  assign done_o = prn_done_d;
  assign best_o = best_q;
  assign best_rate_o = best_rate_q;

  `HWK_ASSERT(pass_after_context_a, pass_in.valid && pass_in.first |-> !s3_last_q, clk_i, rst_ni)
  `HWK_ASSERT(bin_context_held_a, pass_end |=> !pass_end ##1 !pass_end ##1 !pass_end, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(done_known_a, done_o, clk_i, rst_ni)

endmodule
