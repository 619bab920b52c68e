`include "hwk_assert.svh"

module hwk_fft_bfly
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic      clk_i,
    input  logic      shift_i,
    input  fft_cplx_t a_i,
    input  fft_cplx_t b_i,
    output fft_cplx_t u_o,
    output fft_cplx_t v_o,
    output logic      sat_o
);

  localparam int unsigned SumW = FftDataW + 2;

  typedef logic signed [SumW-1:0] sum_t;

  sum_t      sum_re_short;
  sum_t      sum_im_short;
  sum_t      diff_re_short;
  sum_t      diff_im_short;
  sum_t      sum_re_round;
  sum_t      sum_im_round;
  sum_t      diff_re_round;
  sum_t      diff_im_round;
  wide_t     sum_re;
  wide_t     sum_im;
  wide_t     diff_re;
  wide_t     diff_im;
  fft_cplx_t u_q;
  fft_cplx_t v_q;
  logic      sat_q;

  // sums rounded half up by the stage shift
  assign sum_re_short  = sum_t'(a_i.re) + sum_t'(b_i.re) + sum_t'(shift_i);
  assign sum_im_short  = sum_t'(a_i.im) + sum_t'(b_i.im) + sum_t'(shift_i);
  assign diff_re_short = sum_t'(a_i.re) - sum_t'(b_i.re) + sum_t'(shift_i);
  assign diff_im_short = sum_t'(a_i.im) - sum_t'(b_i.im) + sum_t'(shift_i);
  assign sum_re_round  = sum_re_short >>> shift_i;
  assign sum_im_round  = sum_im_short >>> shift_i;
  assign diff_re_round = diff_re_short >>> shift_i;
  assign diff_im_round = diff_im_short >>> shift_i;
  assign sum_re        = wide_t'(sum_re_round);
  assign sum_im        = wide_t'(sum_im_round);
  assign diff_re       = wide_t'(diff_re_round);
  assign diff_im       = wide_t'(diff_im_round);

  always_ff @(posedge clk_i) begin
    u_q.re <= clip16(sum_re);
    u_q.im <= clip16(sum_im);
    v_q.re <= clip16(diff_re);
    v_q.im <= clip16(diff_im);
    sat_q  <= clips16(sum_re) || clips16(sum_im) || clips16(diff_re) || clips16(diff_im);
  end

  assign u_o   = u_q;
  assign v_o   = v_q;
  assign sat_o = sat_q;

endmodule
