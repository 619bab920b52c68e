`include "hwk_assert.svh"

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

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  hwk_fft_pair #(
      .Pair(1)
  ) u_pair (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid_i),
      .in_first_i (in_first_i),
      .in_index_i (in_index_i),
      .in_ctl_i   (in_ctl_i),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_first_o(out_first_o),
      .out_index_o(out_index_o),
      .out_ctl_o  (out_ctl_o),
      .out_data_o (out_data_o),
      .sat_o      (sat_o)
  );

  `HWK_ASSERT_KNOWN(out_valid_known_a, out_valid_o, clk_i, rst_ni)

endmodule
