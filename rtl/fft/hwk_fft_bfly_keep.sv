`include "hwk_assert.svh"

module hwk_fft_bfly_keep
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic        clk_i,
    input  logic        shift_i,
    input  fft_cplx_t   a_i,
    input  fft_cplx_t   b_i,
    output guard_cplx_t u_o,
    output guard_cplx_t v_o,
    output logic        sat_o
);

  localparam int unsigned SumW = FftDataW + 1;

  typedef logic signed [SumW-1:0] sum_t;

  sum_t        sum_re;
  sum_t        sum_im;
  sum_t        diff_re;
  sum_t        diff_im;
  wide_t       sum_re_half;
  wide_t       sum_im_half;
  wide_t       diff_re_half;
  wide_t       diff_im_half;
  guard_cplx_t u_q;
  guard_cplx_t v_q;
  logic        sat_q;

  assign sum_re = sum_t'(a_i.re) + sum_t'(b_i.re);
  assign sum_im = sum_t'(a_i.im) + sum_t'(b_i.im);
  assign diff_re = sum_t'(a_i.re) - sum_t'(b_i.re);
  assign diff_im = sum_t'(a_i.im) - sum_t'(b_i.im);

  // in half units, a shifted stage drops no bit
  assign sum_re_half = shift_i ? wide_t'(sum_re) : wide_t'(sum_re) <<< 1;
  assign sum_im_half = shift_i ? wide_t'(sum_im) : wide_t'(sum_im) <<< 1;
  assign diff_re_half = shift_i ? wide_t'(diff_re) : wide_t'(diff_re) <<< 1;
  assign diff_im_half = shift_i ? wide_t'(diff_im) : wide_t'(diff_im) <<< 1;

  always_ff @(posedge clk_i) begin
    u_q.re <= clip17(sum_re_half);
    u_q.im <= clip17(sum_im_half);
    v_q.re <= clip17(diff_re_half);
    v_q.im <= clip17(diff_im_half);
    sat_q <= clips17(
        sum_re_half
    ) || clips17(
        sum_im_half
    ) || clips17(
        diff_re_half
    ) || clips17(
        diff_im_half
    );
  end

  assign u_o   = u_q;
  assign v_o   = v_q;
  assign sat_o = sat_q;

endmodule
