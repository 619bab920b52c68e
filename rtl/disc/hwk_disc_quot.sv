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

  localparam int unsigned CountW = $clog2(QuotW + 1);

  // One subtract stage is used once per quotient bit, so a division takes QuotW cycles and a
  // new one may start in the cycle of the last step.
  logic [CountW-1:0] count_q;
  logic last_q;
  logic out_valid_q;
  sum_t rem_q;
  sum_t den_q;
  logic [QuotW-2:0] quot_q;
  logic neg_q;
  logic zero_q;
  logic [TagW-1:0] tag_q;
  logic [QuotW-1:0] final_quot_q;
  logic final_neg_q;
  logic final_zero_q;
  logic [TagW-1:0] final_tag_q;
  disc_t ratio_q;
  logic [TagW-1:0] out_tag_q;

  logic take;
  sum_t left;
  logic last;

  assign take = (rem_q >= den_q);
  assign left = take ? rem_q - den_q : rem_q;
  assign last = (count_q == CountW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      last_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (valid_i) begin
        count_q <= CountW'(QuotW);
      end else if (count_q != '0) begin
        count_q <= count_q - 1'b1;
      end
      last_q <= last;
      out_valid_q <= last_q;
    end
  end

  // difference and sum of the envelopes
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      neg_q <= (late_i > early_i);
      rem_q  <= (late_i > early_i) ? sum_t'(late_i) - sum_t'(early_i) :
          sum_t'(early_i) - sum_t'(late_i);
      den_q <= sum_t'(early_i) + sum_t'(late_i);
      zero_q <= (early_i == '0) && (late_i == '0);
      quot_q <= '0;
      tag_q <= tag_i;
    end else if (count_q != '0) begin
      rem_q  <= left << 1;
      quot_q <= {quot_q[QuotW-3:0], take};
    end
  end

  // restoring division, one quotient bit per cycle from the top
  always_ff @(posedge clk_i) begin
    if (last) begin
      final_quot_q <= {quot_q, take};
      final_neg_q  <= neg_q;
      final_zero_q <= zero_q;
      final_tag_q  <= tag_q;
    end
  end

  // a ratio of exactly one saturates
  disc_t magnitude;

  assign magnitude = final_quot_q[QuotW-1] ? disc_t'(16'h7FFF) : disc_t'(final_quot_q);

  always_ff @(posedge clk_i) begin
    if (last_q) begin
      if (final_zero_q) begin
        ratio_q <= '0;
      end else begin
        ratio_q <= final_neg_q ? -magnitude : magnitude;
      end
      out_tag_q <= final_tag_q;
    end
  end

  assign valid_o = out_valid_q;
  assign ratio_o = ratio_q;
  assign tag_o   = out_tag_q;

  `HWK_ASSERT_KNOWN(count_known_a, count_q, clk_i, rst_ni)
  `HWK_ASSERT(one_division_a, valid_i |-> (count_q <= CountW'(1)), clk_i, rst_ni)

endmodule
