`include "hwk_assert.svh"

module hwk_disc_quot
  import hwk_pkg::*;
  import hwk_disc_pkg::*;
#(
    parameter int unsigned TagW = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  mag_t             early_i,
    input  mag_t             late_i,
    input  logic  [TagW-1:0] tag_i,
    output logic             valid_o,
    output disc_t            ratio_o,
    output logic  [TagW-1:0] tag_o
);

  typedef logic [SumW-1:0] sum_t;

  logic [QuotW:0] valid_q;
  sum_t rem_q[QuotW+1];
  sum_t den_q[QuotW+1];
  logic [QuotW-1:0] quot_q[QuotW+1];
  logic neg_q[QuotW+1];
  logic [TagW-1:0] tag_q[QuotW+1];
  logic out_valid_q;
  disc_t ratio_q;
  logic [TagW-1:0] out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[QuotW-1:0], valid_i};
      out_valid_q <= valid_q[QuotW];
    end
  end

  // difference and sum of the envelopes
  always_ff @(posedge clk_i) begin
    neg_q[0] <= (late_i > early_i);
    rem_q[0] <= (late_i > early_i) ? sum_t'(late_i) - sum_t'(early_i) : sum_t'(early_i) - sum_t'(late_i);
    den_q[0] <= sum_t'(early_i) + sum_t'(late_i);
    quot_q[0] <= '0;
    tag_q[0] <= tag_i;
  end

  // restoring division, one quotient bit per stage from the top
  for (genvar k = 0; k < QuotW; k++) begin : g_step
    logic take;
    sum_t left;

    assign take = (rem_q[k] >= den_q[k]);
    assign left = take ? rem_q[k] - den_q[k] : rem_q[k];

    always_ff @(posedge clk_i) begin
      rem_q[k+1]  <= left << 1;
      den_q[k+1]  <= den_q[k];
      quot_q[k+1] <= {quot_q[k][QuotW-2:0], take};
      neg_q[k+1]  <= neg_q[k];
      tag_q[k+1]  <= tag_q[k];
    end
  end

  // a ratio of exactly one saturates
  logic [QuotW-1:0] quot_final;
  disc_t magnitude;

  assign quot_final = quot_q[QuotW];
  assign magnitude  = quot_final[QuotW-1] ? disc_t'(16'h7FFF) : disc_t'(quot_final);

  always_ff @(posedge clk_i) begin
    if (den_q[QuotW] == '0) begin
      ratio_q <= '0;
    end else begin
      ratio_q <= neg_q[QuotW] ? -magnitude : magnitude;
    end
    out_tag_q <= tag_q[QuotW];
  end

  assign valid_o = out_valid_q;
  assign ratio_o = ratio_q;
  assign tag_o   = out_tag_q;

  `HWK_ASSERT_KNOWN(valid_known_a, valid_q, clk_i, rst_ni)

endmodule
