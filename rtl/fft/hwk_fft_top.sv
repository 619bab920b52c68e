`include "hwk_assert.svh"

module hwk_fft_top
  import hwk_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  fft_sched_t sched_fwd_i,
    input  fft_sched_t sched_inv_i,
    input  logic       in_valid_i,
    input  fft_meta_t  in_meta_i,
    input  fft_word_t  in_data_i,
    output logic       out_valid_o,
    output logic       out_first_o,
    output fft_meta_t  out_meta_o,
    output fft_exp_t   out_exp_o,
    output logic       out_sat_o,
    output fft_word_t  out_data_o
);

  assign out_valid_o = 1'b0;
  assign out_first_o = 1'b0;
  assign out_meta_o  = '0;
  assign out_exp_o   = '0;
  assign out_sat_o   = 1'b0;
  assign out_data_o  = '0;

endmodule
