`include "hwk_assert.svh"

module hwk_fft_pair
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter  int unsigned Pair       = 0,
    localparam int unsigned Stage      = 2 * Pair + 1,
    localparam int unsigned PairStages = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  logic                         in_first_i,
    input  word_index_t                  in_index_i,
    input  frame_ctl_t                   in_ctl_i,
    input  fft_word_t                    in_data_i,
    output logic                         out_valid_o,
    output logic                         out_first_o,
    output word_index_t                  out_index_o,
    output frame_ctl_t                   out_ctl_o,
    output fft_word_t                    out_data_o,
    output sat_report_t [PairStages-1:0] sat_o
);

  logic                         in_valid_q;
  logic                         in_first_q;
  word_index_t                  in_index_q;
  frame_ctl_t                   in_ctl_q;
  fft_word_t                    in_data_q;
  logic                         mid_valid;
  logic                         mid_first;
  word_index_t                  mid_index;
  frame_ctl_t                   mid_ctl;
  guard_word_t                  mid_data;
  logic        [PairStages-1:0] stage_sat;
  sat_report_t [PairStages-1:0] sat_q;

  // input register, so that the ports reach flops within their budget
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_index_q <= '0;
      in_ctl_q   <= '0;
    end else begin
      in_valid_q <= in_valid_i;
      in_first_q <= in_first_i;
      in_index_q <= in_index_i;
      in_ctl_q   <= in_ctl_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q <= in_data_i;
  end

  hwk_fft_stage_odd #(
      .Stage(Stage),
      .Delay(stage_delay(Stage))
  ) u_odd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_q),
      .in_first_i (in_first_q),
      .in_index_i (in_index_q),
      .in_ctl_i   (in_ctl_q),
      .in_data_i  (in_data_q),
      .out_valid_o(mid_valid),
      .out_first_o(mid_first),
      .out_index_o(mid_index),
      .out_ctl_o  (mid_ctl),
      .out_data_o (mid_data),
      .out_sat_o  (stage_sat[0])
  );

  hwk_fft_stage_even #(
      .Stage(Stage + 1),
      .Delay(stage_delay(Stage + 1))
  ) u_even (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mid_valid),
      .in_first_i (mid_first),
      .in_index_i (mid_index),
      .in_ctl_i   (mid_ctl),
      .in_data_i  (mid_data),
      .out_valid_o(out_valid_o),
      .out_first_o(out_first_o),
      .out_index_o(out_index_o),
      .out_ctl_o  (out_ctl_o),
      .out_data_o (out_data_o),
      .out_sat_o  (stage_sat[1])
  );

  // clipping by frame, registered for the output part
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= '0;
    end else begin
      sat_q[0].hit <= mid_valid && stage_sat[0];
      sat_q[0].id  <= mid_ctl.id;
      sat_q[1].hit <= out_valid_o && stage_sat[1];
      sat_q[1].id  <= out_ctl_o.id;
    end
  end

  assign sat_o = sat_q;

  `HWK_ASSERT(out_first_a, out_first_o |-> out_valid_o && (out_index_o == '0), clk_i, rst_ni)

  if (Pair >= FftPairs - 1) begin : g_bad_pair
    $error("hwk_fft_pair: pair %0d has no general multiplier stage", Pair);
  end

endmodule
