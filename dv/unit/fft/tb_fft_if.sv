interface tb_fft_if (
    input logic clk
);

  import hwk_pkg::*;

  logic       rst_n = 1'b1;
  fft_sched_t sched_fwd;
  fft_sched_t sched_inv;
  logic       in_valid;
  fft_meta_t  in_meta;
  fft_word_t  in_data;
  logic       out_valid;
  logic       out_first;
  fft_meta_t  out_meta;
  fft_exp_t   out_exp;
  logic       out_sat;
  fft_word_t  out_data;
  longint     cycle;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
