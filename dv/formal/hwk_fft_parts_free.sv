// Stand in for the parts of the FFT engine that a proof of one part leaves out. Every output is
// an undriven wire, which the proof script makes free on every cycle, and the proof's wrapper
// assumes of it only what the proof of that part asserts.

`ifndef PROVE_INPUT
module hwk_fft_input
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  fft_sched_t   sched_fwd_i,
    input  fft_sched_t   sched_inv_i,
    input  logic         in_valid_i,
    input  fft_meta_t    in_meta_i,
    input  fft_word_t    in_data_i,
    output logic         out_valid_o,
    output logic         out_first_o,
    output word_index_t  out_index_o,
    output frame_ctl_t   out_ctl_o,
    output fft_word_t    out_data_o,
    output meta_record_t meta_record_o,
    output exp_record_t  exp_record_o
);

  logic         free_valid;
  logic         free_first;
  word_index_t  free_index;
  frame_ctl_t   free_ctl;
  fft_word_t    free_data;
  meta_record_t free_meta_record;
  exp_record_t  free_exp_record;
  logic         unused;

  assign out_valid_o = free_valid;
  assign out_first_o = free_first;
  assign out_index_o = free_index;
  assign out_ctl_o = free_ctl;
  assign out_data_o = free_data;
  assign meta_record_o = free_meta_record;
  assign exp_record_o = free_exp_record;
  assign unused = ^{clk_i, rst_ni, sched_fwd_i, sched_inv_i, in_valid_i, in_meta_i, in_data_i};

endmodule
`endif

`ifndef PROVE_PAIR0
module hwk_fft_pair0
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    input  logic              in_first_i,
    input  word_index_t       in_index_i,
    input  frame_ctl_t        in_ctl_i,
    input  fft_word_t         in_data_i,
    output logic              out_valid_o,
    output logic              out_first_o,
    output word_index_t       out_index_o,
    output frame_ctl_t        out_ctl_o,
    output fft_word_t         out_data_o,
    output sat_report_t [1:0] sat_o
);

  logic              free_valid;
  logic              free_first;
  word_index_t       free_index;
  frame_ctl_t        free_ctl;
  fft_word_t         free_data;
  sat_report_t [1:0] free_sat;
  logic              unused;

  assign out_valid_o = free_valid;
  assign out_first_o = free_first;
  assign out_index_o = free_index;
  assign out_ctl_o   = free_ctl;
  assign out_data_o  = free_data;
  assign sat_o       = free_sat;
  assign unused      = ^{clk_i, rst_ni, in_valid_i, in_first_i, in_index_i, in_ctl_i, in_data_i};

endmodule
`endif

`ifndef PROVE_PAIR1
module hwk_fft_pair1
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    input  logic              in_first_i,
    input  word_index_t       in_index_i,
    input  frame_ctl_t        in_ctl_i,
    input  fft_word_t         in_data_i,
    output logic              out_valid_o,
    output logic              out_first_o,
    output word_index_t       out_index_o,
    output frame_ctl_t        out_ctl_o,
    output fft_word_t         out_data_o,
    output sat_report_t [1:0] sat_o
);

  logic              free_valid;
  logic              free_first;
  word_index_t       free_index;
  frame_ctl_t        free_ctl;
  fft_word_t         free_data;
  sat_report_t [1:0] free_sat;
  logic              unused;

  assign out_valid_o = free_valid;
  assign out_first_o = free_first;
  assign out_index_o = free_index;
  assign out_ctl_o   = free_ctl;
  assign out_data_o  = free_data;
  assign sat_o       = free_sat;
  assign unused      = ^{clk_i, rst_ni, in_valid_i, in_first_i, in_index_i, in_ctl_i, in_data_i};

endmodule
`endif

`ifndef PROVE_PAIR2
module hwk_fft_pair2
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    input  logic              in_first_i,
    input  word_index_t       in_index_i,
    input  frame_ctl_t        in_ctl_i,
    input  fft_word_t         in_data_i,
    output logic              out_valid_o,
    output logic              out_first_o,
    output word_index_t       out_index_o,
    output frame_ctl_t        out_ctl_o,
    output fft_word_t         out_data_o,
    output sat_report_t [1:0] sat_o
);

  logic              free_valid;
  logic              free_first;
  word_index_t       free_index;
  frame_ctl_t        free_ctl;
  fft_word_t         free_data;
  sat_report_t [1:0] free_sat;
  logic              unused;

  assign out_valid_o = free_valid;
  assign out_first_o = free_first;
  assign out_index_o = free_index;
  assign out_ctl_o   = free_ctl;
  assign out_data_o  = free_data;
  assign sat_o       = free_sat;
  assign unused      = ^{clk_i, rst_ni, in_valid_i, in_first_i, in_index_i, in_ctl_i, in_data_i};

endmodule
`endif

`ifndef PROVE_PAIR3
module hwk_fft_pair3
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    input  logic              in_first_i,
    input  word_index_t       in_index_i,
    input  frame_ctl_t        in_ctl_i,
    input  fft_word_t         in_data_i,
    output logic              out_valid_o,
    output logic              out_first_o,
    output word_index_t       out_index_o,
    output frame_ctl_t        out_ctl_o,
    output fft_word_t         out_data_o,
    output sat_report_t [1:0] sat_o
);

  logic              free_valid;
  logic              free_first;
  word_index_t       free_index;
  frame_ctl_t        free_ctl;
  fft_word_t         free_data;
  sat_report_t [1:0] free_sat;
  logic              unused;

  assign out_valid_o = free_valid;
  assign out_first_o = free_first;
  assign out_index_o = free_index;
  assign out_ctl_o   = free_ctl;
  assign out_data_o  = free_data;
  assign sat_o       = free_sat;
  assign unused      = ^{clk_i, rst_ni, in_valid_i, in_first_i, in_index_i, in_ctl_i, in_data_i};

endmodule
`endif

`ifndef PROVE_OUTPUT
module hwk_fft_output
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  logic                         in_first_i,
    input  word_index_t                  in_index_i,
    input  frame_ctl_t                   in_ctl_i,
    input  fft_word_t                    in_data_i,
    input  meta_record_t                 meta_record_i,
    input  exp_record_t                  exp_record_i,
    input  sat_report_t  [FftStages-4:0] sat_i,
    output logic                         out_valid_o,
    output logic                         out_first_o,
    output fft_meta_t                    out_meta_o,
    output fft_exp_t                     out_exp_o,
    output logic                         out_sat_o,
    output fft_word_t                    out_data_o
);

  logic      free_valid;
  logic      free_first;
  fft_meta_t free_meta;
  fft_exp_t  free_exp;
  logic      free_sat;
  fft_word_t free_data;
  logic      unused;

  assign out_valid_o = free_valid;
  assign out_first_o = free_first;
  assign out_meta_o = free_meta;
  assign out_exp_o = free_exp;
  assign out_sat_o = free_sat;
  assign out_data_o = free_data;
  assign unused      = ^{clk_i, rst_ni, in_valid_i, in_first_i, in_index_i, in_ctl_i, in_data_i,
                         meta_record_i, exp_record_i, sat_i};

endmodule
`endif
