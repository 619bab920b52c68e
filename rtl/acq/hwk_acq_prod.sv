`include "hwk_assert.svh"

module hwk_acq_prod
  import hwk_pkg::*;
  import hwk_acq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  shift_t      prod_shift_i,
    input  bin_t        bin_count_i,
    input  logic        fft_valid_i,
    input  logic        fft_first_i,
    input  fft_meta_t   fft_meta_i,
    input  fft_exp_t    fft_exp_i,
    input  logic        fft_sat_i,
    input  fft_word_t   fft_data_i,
    output logic        out_valid_o,
    output fft_meta_t   out_meta_o,
    output fft_word_t   out_data_o,
    output logic        inv_done_o,
    output prn_t        prn_o,
    output prod_flags_t flags_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned MulLatency = 3;
  localparam int unsigned Latency = 1 + MulLatency + 3;
  localparam int unsigned ProductW = 2 * FftDataW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned PreW = FftDataW + 1;
  localparam int unsigned RoundW = SumW + 1;

  typedef logic signed [SumW-1:0] product_t;
  typedef logic signed [PreW-1:0] pre_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [RoundW-1:0] round_t;

  typedef struct packed {
    logic      valid;
    logic      last;
    fft_meta_t meta;
  } side_t;

  acq_tag_t tag;
  acq_tag_t out_tag;
  logic code_frame;
  logic signal_frame;
  word_index_t word_q;
  word_index_t word;
  fft_exp_t code_exp_q;
  prn_t prn_q;
  prod_flags_t flags_q;
  prod_flags_t flags_done_q;
  prn_t prn_done_q;
  side_t [Latency-1:0] side_q;
  side_t side;
  fft_word_t spectrum;
  fft_word_t fwd_q;
  fft_word_t conj;
  pre_t [FftLanes-1:0][2:0] pre;
  product_t [FftLanes-1:0][2:0] product;
  sum_t [FftLanes-1:0][1:0] sum_q;
  round_t [FftLanes-1:0][1:0] round_q;
  fft_word_t data_q;
  logic [FftLanes-1:0][1:0] clip;
  logic inv_done_q;
  round_t round_add;
  shift_t shift_q;
  bin_t bin_count_q;
  logic in_valid_q;
  logic in_first_q;
  fft_meta_t in_meta_q;
  fft_exp_t in_exp_q;
  logic in_sat_q;
  fft_word_t in_data_q;

  // The FFT output is taken through a register before any logic, which delays the whole
  // part by one cycle and keeps the ports within their input budget.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_meta_q  <= '0;
      in_exp_q   <= '0;
      in_sat_q   <= 1'b0;
    end else begin
      in_valid_q <= fft_valid_i;
      in_first_q <= fft_first_i;
      in_meta_q  <= fft_meta_i;
      in_exp_q   <= fft_exp_i;
      in_sat_q   <= fft_sat_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= fft_data_i;
  end

  assign tag = acq_tag_t'(in_meta_q.tag);
  assign out_tag = acq_tag_t'(side_q[Latency-1].meta.tag);
  assign code_frame = in_valid_q && !in_meta_q.inverse && tag.code;
  assign signal_frame = in_valid_q && !in_meta_q.inverse && !tag.code;
  assign word = in_first_q ? '0 : word_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (in_valid_q) begin
      word_q <= word;
    end
  end

  // The search settings hold for the whole search, so they are taken through a
  // register to keep the ports off the arithmetic.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
      bin_count_q <= '0;
    end else begin
      shift_q <= prod_shift_i;
      bin_count_q <= bin_count_i;
    end
  end

  // conjugated code spectrum
  function automatic fft_data_t negate_sat(fft_data_t value);
    return (value == fft_data_t'(-32768)) ? fft_data_t'(32767) : -value;
  endfunction

  // The spectrum is stored as it arrives and conjugated as it is read, which
  // keeps the input register straight on the ram.
  always_comb begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      conj[l].re = spectrum[l].re;
      conj[l].im = negate_sat(spectrum[l].im);
    end
  end


  for (genvar l = 0; l < FftLanes; l++) begin : g_bank
    hwk_ram_sp #(
        .Depth   (FftWords),
        .Width   (2 * FftDataW),
        .HoldRead(1'b0)
    ) u_spectrum (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .en_i   (code_frame || signal_frame),
        .we_i   (code_frame),
        .addr_i (word),
        .wdata_i(in_data_q[l]),
        .rdata_o(spectrum[l])
    );
  end

  // code exponent, prn and flags of the search in flight
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      code_exp_q <= '0;
      prn_q <= '0;
      flags_q <= '0;
      flags_done_q <= '0;
      prn_done_q <= '0;
    end else begin
      if (code_frame && in_first_q) begin
        code_exp_q <= in_exp_q;
        prn_q <= tag.bin;
      end

      // a cm search has a code frame per item, and only the prn's first one clears the flags
      if (code_frame && in_first_q && tag.first_ms) begin
        flags_q.fft_sat <= in_sat_q;
      end else if ((code_frame || signal_frame) && in_sat_q) begin
        flags_q.fft_sat <= 1'b1;
      end
      if (side_q[Latency-2].valid && |clip) begin
        flags_q.prod_sat <= 1'b1;
      end else if (code_frame && in_first_q && tag.first_ms) begin
        flags_q.prod_sat <= 1'b0;
      end
      if (inv_done_o && out_tag.last_ms && out_tag.bin == bin_count_q - 1'b1) begin
        flags_done_q <= flags_q;
        prn_done_q   <= prn_q;
      end
    end
  end

  // inverse frame side band, tagged with the product exponent
  always_comb begin
    acq_tag_t inv_tag;
    inv_tag = tag;
    inv_tag.exp_sum = exp_sum_t'(in_exp_q) + exp_sum_t'(code_exp_q);
    side.valid = signal_frame;
    side.last = (word == word_index_t'(FftWords - 1));
    side.meta = '{inverse: 1'b1, tag: inv_tag};
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      side_q <= '0;
    end else begin
      side_q[0] <= side;
      for (int unsigned k = 1; k < Latency; k++) begin
        side_q[k] <= side_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fwd_q <= in_data_q;
  end

  // Three real products serve the complex product: k0 = cr (fr + fi), k1 = fr (ci - cr) and
  // k2 = fi (cr + ci), so that re = k0 - k2 and im = k0 + k1, exact in SumW bits.
  for (genvar l = 0; l < FftLanes; l++) begin : g_lane
    assign pre[l][0] = pre_t'(fwd_q[l].re) + pre_t'(fwd_q[l].im);
    assign pre[l][1] = pre_t'(conj[l].im) - pre_t'(conj[l].re);
    assign pre[l][2] = pre_t'(conj[l].re) + pre_t'(conj[l].im);

    hwk_corr_mult #(
        .AW(PreW),
        .BW(FftDataW)
    ) u_mul_sum (
        .clk_i(clk_i),
        .a_i  (pre[l][0]),
        .b_i  (conj[l].re),
        .p_o  (product[l][0])
    );

    hwk_corr_mult #(
        .AW(PreW),
        .BW(FftDataW)
    ) u_mul_re (
        .clk_i(clk_i),
        .a_i  (pre[l][1]),
        .b_i  (fwd_q[l].re),
        .p_o  (product[l][1])
    );

    hwk_corr_mult #(
        .AW(PreW),
        .BW(FftDataW)
    ) u_mul_im (
        .clk_i(clk_i),
        .a_i  (pre[l][2]),
        .b_i  (fwd_q[l].im),
        .p_o  (product[l][2])
    );
  end

  // complex sum, rounding constant, shift and clip
  assign round_add = (shift_q == '0) ? '0 : round_t'(1) <<< (shift_q - 1'b1);

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      sum_q[l][0] <= product[l][0] - product[l][2];
      sum_q[l][1] <= product[l][0] + product[l][1];
      for (int unsigned c = 0; c < 2; c++) begin
        round_q[l][c] <= round_t'(sum_q[l][c]) + round_add;
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        round_t shifted;
        shifted = round_q[l][c] >>> shift_q;
        clip[l][c] = (shifted > round_t'(32767)) || (shifted < -round_t'(32768));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      round_t shifted_re;
      round_t shifted_im;
      shifted_re = round_q[l][0] >>> shift_q;
      shifted_im = round_q[l][1] >>> shift_q;
      data_q[l].re <= clip[l][0] ? (shifted_re[RoundW-1] ? fft_data_t'(-32768) : fft_data_t'(32767))
          : fft_data_t'(shifted_re);
      data_q[l].im <= clip[l][1] ? (shifted_im[RoundW-1] ? fft_data_t'(-32768) : fft_data_t'(32767))
          : fft_data_t'(shifted_im);
    end
  end

  assign out_valid_o = side_q[Latency-1].valid;
  assign out_meta_o  = side_q[Latency-1].meta;
  assign out_data_o  = data_q;
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      inv_done_q <= 1'b0;
    end else begin
      inv_done_q <= side_q[Latency-2].valid && side_q[Latency-2].last;
    end
  end

  assign inv_done_o = inv_done_q;
  assign prn_o = prn_done_q;
  assign flags_o = flags_done_q;

  `HWK_ASSERT_KNOWN(valid_known_a, {out_valid_o, inv_done_o}, clk_i, rst_ni)

endmodule
