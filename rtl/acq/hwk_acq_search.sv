`include "hwk_assert.svh"

module hwk_acq_search
  import hwk_pkg::*;
  import hwk_acq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  bin_t        bin_count_i,
    input  carr_rate_t  first_rate_i,
    input  carr_rate_t  step_i,
    input  logic        cm_i,
    input  cm_width_t   cm_width_i,
    input  logic        fft_valid_i,
    input  logic        fft_first_i,
    input  fft_meta_t   fft_meta_i,
    input  fft_exp_t    fft_exp_i,
    input  logic        fft_sat_i,
    input  fft_word_t   fft_data_i,
    output logic        done_o,
    output bin_result_t best_o,
    output carr_rate_t  best_rate_o,
    output exp_sum_t    reference_o,
    output logic        acc_sat_o,
    output logic        fft_sat_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  logic                             sum_valid;
  logic                             sum_first;
  logic                             sum_last;
  word_index_t                      sum_word;
  bin_t                             sum_bin;
  logic        [FftLanes-1:0][31:0] sums;
  logic                             pass_valid;
  logic                             pass_first;
  logic                             pass_last;
  logic                             pass_flush;
  word_index_t                      pass_word;
  logic        [FftLanes-1:0][31:0] pass_sums;

  // search settings
  // They hold for the whole search, so they are taken through registers to
  // keep the ports off the alignment and peak arithmetic.
  bin_t                             bin_count_q;
  carr_rate_t                       first_rate_q;
  carr_rate_t                       step_q;
  logic                             cm_q;
  cm_width_t                        cm_width_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      bin_count_q  <= '0;
      first_rate_q <= '0;
      step_q       <= '0;
      cm_q         <= 1'b0;
      cm_width_q   <= '0;
    end else begin
      bin_count_q  <= bin_count_i;
      first_rate_q <= first_rate_i;
      step_q       <= step_i;
      cm_q         <= cm_i;
      cm_width_q   <= cm_width_i;
    end
  end

  // fft output, registered so that the ports reach flops within their budget
  logic      fft_valid_q;
  logic      fft_first_q;
  fft_meta_t fft_meta_q;
  fft_exp_t  fft_exp_q;
  logic      fft_sat_q;
  fft_word_t fft_data_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fft_valid_q <= 1'b0;
      fft_first_q <= 1'b0;
      fft_meta_q  <= '0;
      fft_exp_q   <= '0;
      fft_sat_q   <= 1'b0;
    end else begin
      fft_valid_q <= fft_valid_i;
      fft_first_q <= fft_first_i;
      fft_meta_q  <= fft_meta_i;
      fft_exp_q   <= fft_exp_i;
      fft_sat_q   <= fft_sat_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fft_data_q <= fft_data_i;
  end

  hwk_acq_power u_power (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .bin_count_i (bin_count_q),
      .fft_valid_i (fft_valid_q),
      .fft_first_i (fft_first_q),
      .fft_meta_i  (fft_meta_q),
      .fft_exp_i   (fft_exp_q),
      .fft_sat_i   (fft_sat_q),
      .fft_data_i  (fft_data_q),
      .sum_valid_o (sum_valid),
      .sum_first_o (sum_first),
      .sum_last_o  (sum_last),
      .sum_word_o  (sum_word),
      .sum_bin_o   (sum_bin),
      .sum_o       (sums),
      .pass_valid_o(pass_valid),
      .pass_first_o(pass_first),
      .pass_last_o (pass_last),
      .pass_flush_o(pass_flush),
      .pass_word_o (pass_word),
      .pass_o      (pass_sums),
      .reference_o (reference_o),
      .acc_sat_o   (acc_sat_o),
      .fft_sat_o   (fft_sat_o)
  );

  hwk_acq_peak u_peak (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .first_rate_i(first_rate_q),
      .step_i      (step_q),
      .cm_i        (cm_q),
      .cm_width_i  (cm_width_q),
      .sum_valid_i (sum_valid),
      .sum_first_i (sum_first),
      .sum_last_i  (sum_last),
      .sum_word_i  (sum_word),
      .sum_bin_i   (sum_bin),
      .sum_i       (sums),
      .pass_valid_i(pass_valid),
      .pass_first_i(pass_first),
      .pass_last_i (pass_last),
      .pass_flush_i(pass_flush),
      .pass_word_i (pass_word),
      .pass_i      (pass_sums),
      .done_o      (done_o),
      .best_o      (best_o),
      .best_rate_o (best_rate_o)
  );

  `HWK_ASSERT_KNOWN(done_known_a, done_o, clk_i, rst_ni)

endmodule
