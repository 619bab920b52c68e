`include "hwk_assert.svh"

module hwk_fft_stage_c8
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter  int unsigned Stage   = FftStages - 1,
    localparam int unsigned Latency = 7
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          in_valid_i,
    input  logic          in_first_i,
    input  word_index_t   in_index_i,
    input  frame_ctl_t    in_ctl_i,
    input  guard_word_t   in_data_i,
    output logic          out_valid_o,
    output logic          out_first_o,
    output word_index_t   out_index_o,
    output frame_ctl_t    out_ctl_o,
    output quarter_word_t out_data_o,
    output logic          out_sat_o
);

  localparam int unsigned Pairs = FftLanes / 2;
  localparam int unsigned ExactDepth = 4;
  localparam int unsigned ProductDepth = 5;

  quarter_word_t                    bfly_data;
  logic          [       Pairs-1:0] bfly_sat;
  logic                             odd_q;
  logic                             inverse_q;
  quarter_word_t                    exact_q;
  logic                             exact_sat_q;
  quarter_word_t [  ExactDepth-1:0] exact_line_q;
  logic          [  ExactDepth-1:0] exact_sat_line_q;
  logic          [ProductDepth-1:0] odd_line_q;
  quarter_cplx_t [       Pairs-1:0] product;
  logic          [       Pairs-1:0] product_sat;
  quarter_word_t                    out_q;
  logic                             sat_q;

  // butterflies across lanes 0-2 and 1-3, exact in quarter units
  for (genvar g = 0; g < Pairs; g++) begin : g_pair
    hwk_fft_bfly_quarter u_bfly (
        .clk_i  (clk_i),
        .shift_i(in_ctl_i.shift[Stage-1]),
        .a_i    (in_data_i[g]),
        .b_i    (in_data_i[g+Pairs]),
        .u_o    (bfly_data[g]),
        .v_o    (bfly_data[g+Pairs]),
        .sat_o  (bfly_sat[g])
    );
  end

  // Odd words carry n3 = 1, so lane 1 takes W8^1, lane 2 takes -j and lane 3
  // takes W8^3. Even words pass unchanged.
  always_ff @(posedge clk_i) begin
    odd_q     <= in_index_i[0];
    inverse_q <= in_ctl_i.inverse;
  end

  hwk_fft_c8mul #(
      .Exponent(1)
  ) u_c8mul_1 (
      .clk_i    (clk_i),
      .inverse_i(inverse_q),
      .a_i      (bfly_data[1]),
      .p_o      (product[0]),
      .sat_o    (product_sat[0])
  );

  hwk_fft_c8mul #(
      .Exponent(3)
  ) u_c8mul_3 (
      .clk_i    (clk_i),
      .inverse_i(inverse_q),
      .a_i      (bfly_data[3]),
      .p_o      (product[1]),
      .sat_o    (product_sat[1])
  );

  always_ff @(posedge clk_i) begin
    exact_q     <= bfly_data;
    exact_sat_q <= |bfly_sat;
    if (odd_q) begin
      exact_q[2] <= rotate_quarter(bfly_data[2], inverse_q);
      if (rotate_quarter_clips(bfly_data[2], inverse_q)) begin
        exact_sat_q <= 1'b1;
      end
    end
    exact_line_q[0]     <= exact_q;
    exact_sat_line_q[0] <= exact_sat_q;
    for (int i = 1; i < ExactDepth; i++) begin
      exact_line_q[i]     <= exact_line_q[i-1];
      exact_sat_line_q[i] <= exact_sat_line_q[i-1];
    end
    odd_line_q[0] <= odd_q;
    for (int i = 1; i < ProductDepth; i++) begin
      odd_line_q[i] <= odd_line_q[i-1];
    end
  end

  always_ff @(posedge clk_i) begin
    out_q <= exact_line_q[ExactDepth-1];
    sat_q <= exact_sat_line_q[ExactDepth-1];
    if (odd_line_q[ProductDepth-1]) begin
      out_q[1] <= product[0];
      out_q[3] <= product[1];
      sat_q    <= exact_sat_line_q[ExactDepth-1] || |product_sat;
    end
  end

  assign out_data_o = out_q;
  assign out_sat_o  = sat_q;

  hwk_fft_frame_delay #(
      .Delay(Latency)
  ) u_out_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(in_first_i),
      .ctl_i  (in_ctl_i),
      .valid_o(out_valid_o),
      .first_o(out_first_o),
      .index_o(out_index_o),
      .ctl_o  (out_ctl_o)
  );

  `HWK_ASSERT(frame_index_a, in_first_i |-> in_valid_i && in_index_i == '0, clk_i, rst_ni)

endmodule
