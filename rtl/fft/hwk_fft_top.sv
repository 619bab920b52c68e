`include "hwk_assert.svh"

module hwk_fft_top
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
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

  localparam int unsigned Links = FftPairs;
  localparam int unsigned PairStages = 2;

  // part chain, link 0 leaves the input part and link j leaves pair j-1
  logic                                        link_valid  [Links];
  logic                                        link_first  [Links];
  word_index_t                                 link_index  [Links];
  frame_ctl_t                                  link_ctl    [Links];
  fft_word_t                                   link_data   [Links];
  sat_report_t  [FftPairs-2:0][PairStages-1:0] pair_sat;
  meta_record_t                                meta_record;
  exp_record_t                                 exp_record;

  hwk_fft_input u_input (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sched_fwd_i  (sched_fwd_i),
      .sched_inv_i  (sched_inv_i),
      .in_valid_i   (in_valid_i),
      .in_meta_i    (in_meta_i),
      .in_data_i    (in_data_i),
      .out_valid_o  (link_valid[0]),
      .out_first_o  (link_first[0]),
      .out_index_o  (link_index[0]),
      .out_ctl_o    (link_ctl[0]),
      .out_data_o   (link_data[0]),
      .meta_record_o(meta_record),
      .exp_record_o (exp_record)
  );

  hwk_fft_pair0 u_pair0 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (link_valid[0]),
      .in_first_i (link_first[0]),
      .in_index_i (link_index[0]),
      .in_ctl_i   (link_ctl[0]),
      .in_data_i  (link_data[0]),
      .out_valid_o(link_valid[1]),
      .out_first_o(link_first[1]),
      .out_index_o(link_index[1]),
      .out_ctl_o  (link_ctl[1]),
      .out_data_o (link_data[1]),
      .sat_o      (pair_sat[0])
  );

  hwk_fft_pair1 u_pair1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (link_valid[1]),
      .in_first_i (link_first[1]),
      .in_index_i (link_index[1]),
      .in_ctl_i   (link_ctl[1]),
      .in_data_i  (link_data[1]),
      .out_valid_o(link_valid[2]),
      .out_first_o(link_first[2]),
      .out_index_o(link_index[2]),
      .out_ctl_o  (link_ctl[2]),
      .out_data_o (link_data[2]),
      .sat_o      (pair_sat[1])
  );

  hwk_fft_pair2 u_pair2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (link_valid[2]),
      .in_first_i (link_first[2]),
      .in_index_i (link_index[2]),
      .in_ctl_i   (link_ctl[2]),
      .in_data_i  (link_data[2]),
      .out_valid_o(link_valid[3]),
      .out_first_o(link_first[3]),
      .out_index_o(link_index[3]),
      .out_ctl_o  (link_ctl[3]),
      .out_data_o (link_data[3]),
      .sat_o      (pair_sat[2])
  );

  hwk_fft_pair3 u_pair3 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (link_valid[3]),
      .in_first_i (link_first[3]),
      .in_index_i (link_index[3]),
      .in_ctl_i   (link_ctl[3]),
      .in_data_i  (link_data[3]),
      .out_valid_o(link_valid[4]),
      .out_first_o(link_first[4]),
      .out_index_o(link_index[4]),
      .out_ctl_o  (link_ctl[4]),
      .out_data_o (link_data[4]),
      .sat_o      (pair_sat[3])
  );

  hwk_fft_output u_output (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (link_valid[4]),
      .in_first_i   (link_first[4]),
      .in_index_i   (link_index[4]),
      .in_ctl_i     (link_ctl[4]),
      .in_data_i    (link_data[4]),
      .meta_record_i(meta_record),
      .exp_record_i (exp_record),
      .sat_i        (pair_sat),
      .out_valid_o  (out_valid_o),
      .out_first_o  (out_first_o),
      .out_meta_o   (out_meta_o),
      .out_exp_o    (out_exp_o),
      .out_sat_o    (out_sat_o),
      .out_data_o   (out_data_o)
  );

  `HWK_ASSERT(link_first_a, link_first[0] |-> link_valid[0] && (link_index[0] == '0), clk_i, rst_ni)

endmodule
