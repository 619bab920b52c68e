`include "hwk_assert.svh"

module hwk_code_ca_gen
  import hwk_pkg::*;
  import hwk_code_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              load_i,
    input  logic        [5:0] load_prn_i,
    input  gold_state_t       load_g1_i,
    input  gold_state_t       load_g2_i,
    input  logic              step_i,
    output logic              chip_o,
    output gold_state_t       g1_o,
    output gold_state_t       g2_o
);

  gold_state_t g1_q;
  gold_state_t g2_q;
  ca_taps_t    taps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g1_q   <= '1;
      g2_q   <= '1;
      taps_q <= '{first: 4'd2, second: 4'd6};
    end else if (load_i) begin
      g1_q   <= load_g1_i;
      g2_q   <= load_g2_i;
      taps_q <= ca_taps(load_prn_i);
    end else if (step_i) begin
      g1_q <= g1_step(g1_q);
      g2_q <= g2_step(g2_q);
    end
  end

  assign chip_o = ca_chip(g1_q[GoldW-1], g2_q, taps_q);
  assign g1_o   = g1_q;
  assign g2_o   = g2_q;

  `HWK_ASSERT(prn_in_range_a, load_i |-> (load_prn_i >= 6'd1) && (32'(load_prn_i) <= MaxPrn),
              clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ctrl_known_a, {load_i, step_i}, clk_i, rst_ni)

endmodule
