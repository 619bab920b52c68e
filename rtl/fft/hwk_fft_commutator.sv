`include "hwk_assert.svh"

module hwk_fft_commutator
  import hwk_pkg::*;
#(
    parameter int unsigned LaneW = $bits(fft_cplx_t),
    parameter int unsigned Delay = 1,
    parameter bit          Ram   = (FftLanes * LaneW * Delay >= 4096)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cross_i,
    input  logic [FftLanes-1:0][LaneW-1:0] data_i,
    output logic [FftLanes-1:0][LaneW-1:0] data_o
);

  logic [FftLanes-1:0][LaneW-1:0] line_in;
  logic [FftLanes-1:0][LaneW-1:0] line_out;

  // Lanes 1 and 3 are delayed ahead of the switch and lanes 0 and 2 after it.
  // Both delays share one line.
  for (genvar g = 0; g < FftLanes / 2; g++) begin : g_pair
    assign line_in[2*g]   = cross_i ? line_out[2*g+1] : data_i[2*g];
    assign line_in[2*g+1] = data_i[2*g+1];
    assign data_o[2*g]    = line_out[2*g];
    assign data_o[2*g+1]  = cross_i ? data_i[2*g] : line_out[2*g+1];
  end

  hwk_fft_delay #(
      .Width(FftLanes * LaneW),
      .Delay(Delay),
      .Ram  (Ram)
  ) u_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(line_in),
      .data_o(line_out)
  );

  `HWK_ASSERT_KNOWN(cross_known_a, cross_i, clk_i, rst_ni)

endmodule
