`include "hwk_assert.svh"

module hwk_loop_aid_split
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
#(
    parameter int unsigned TagW = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    output logic                   ready_o,
    input  logic signed [    32:0] doppler_i,
    input  logic        [TagW-1:0] tag_i,
    input  issue_slot_t            slot_i,
    output mul_req_t               mul_a_o,
    output mul_req_t               mul_b_o,
    input  mul_p_t                 mul_a_i,
    input  mul_p_t                 mul_b_i,
    output logic                   valid_o,
    output logic signed [    32:0] quot_o,
    output aid_rem_t               rem_o,
    output logic        [TagW-1:0] tag_o
);

  localparam int unsigned ScaledW = 39;
  localparam int unsigned RecipW = 39;
  localparam int unsigned RecipShift = 44;
  localparam int unsigned EstW = 34;
  localparam int unsigned RecipLowW = 20;
  localparam int unsigned SumW = 60;
  localparam int unsigned SumLowW = SumW / 2;
  localparam int unsigned SumHighW = SumW - SumLowW;
  localparam int unsigned Done = MulLatency + 4;

  // ceil(2^44 / 77)
  localparam logic signed [RecipW-1:0] Recip = 39'sd228469948629;

  typedef logic signed [ScaledW-1:0] scaled_t;
  typedef logic signed [EstW-1:0] est_t;
  typedef logic signed [SumW-1:0] sum_t;

  localparam scaled_t Modulus = scaled_t'(AidModulus);

  // scale by 60, held until the split ends
  logic busy_q;
  logic pending_q;
  logic issue;
  scaled_t scaled_q;
  logic [TagW-1:0] tag_q;
  logic [Done:0] stage_q;

  assign issue   = pending_q && SlotsSplit[slot_i];
  assign ready_o = !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      pending_q <= 1'b0;
      stage_q <= '0;
    end else begin
      if (valid_i) begin
        busy_q <= 1'b1;
      end else if (stage_q[Done]) begin
        busy_q <= 1'b0;
      end
      pending_q <= valid_i || (pending_q && !issue);
      stage_q   <= {stage_q[Done-1:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      scaled_q <= (ScaledW'(doppler_i) <<< 6) - (ScaledW'(doppler_i) <<< 2);
      tag_q <= tag_i;
    end
  end

  // the reciprocal multiply in two passes, the low 20 bits of the reciprocal on one multiplier
  // and the rest on the other
  always_comb begin
    mul_a_o = '0;
    mul_b_o = '0;
    if (issue) begin
      mul_a_o = '{
          valid: 1'b1,
          a: mul_a_t'(scaled_q),
          b: mul_b_t'($signed({1'b0, Recip[RecipLowW-1:0]}))
      };
      mul_b_o = '{
          valid: 1'b1,
          a: mul_a_t'(scaled_q),
          b: mul_b_t'($signed(Recip[RecipW-1:RecipLowW]))
      };
    end
  end

  // product >>> 44 is (high + (low >>> 20)) >>> 24, added in two halves with the carry
  // registered
  sum_t low_shifted;
  sum_t high_product;
  logic [SumLowW:0] sum_low_q;
  logic [SumHighW-1:0] high_a_q;
  logic [SumHighW-1:0] high_b_q;
  sum_t sum;

  assign low_shifted = sum_t'(mul_a_i >>> RecipLowW);
  assign high_product = sum_t'(mul_b_i);
  assign sum = $signed(
      {high_a_q + high_b_q + SumHighW'(sum_low_q[SumLowW]), sum_low_q[SumLowW-1:0]}
  );

  always_ff @(posedge clk_i) begin
    sum_low_q <= {1'b0, low_shifted[SumLowW-1:0]} + {1'b0, high_product[SumLowW-1:0]};
    high_a_q  <= low_shifted[SumW-1:SumLowW];
    high_b_q  <= high_product[SumW-1:SumLowW];
  end

  // estimate and its multiple of 77
  est_t est_q[4];
  scaled_t part_a_q;
  scaled_t part_b_q;
  scaled_t part_b_d_q;
  scaled_t rem_q[2];

  always_ff @(posedge clk_i) begin
    est_q[0]   <= est_t'(sum >>> (RecipShift - RecipLowW));

    part_a_q   <= (ScaledW'(est_q[0]) <<< 6) + (ScaledW'(est_q[0]) <<< 3);
    part_b_q   <= (ScaledW'(est_q[0]) <<< 2) + ScaledW'(est_q[0]);
    est_q[1]   <= est_q[0];

    rem_q[0]   <= scaled_q - part_a_q;
    part_b_d_q <= part_b_q;
    est_q[2]   <= est_q[1];

    rem_q[1]   <= rem_q[0] - part_b_d_q;
    est_q[3]   <= est_q[2];
  end

  // one correction step either way
  logic out_valid_q;
  logic signed [32:0] quot_q;
  aid_rem_t rem_out_q;
  logic low;
  logic high;

  assign low  = (rem_q[1] < 0);
  assign high = (rem_q[1] >= Modulus);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= stage_q[Done];
    end
  end

  always_ff @(posedge clk_i) begin
    if (low) begin
      quot_q <= 33'(est_q[3] - est_t'(1));
      rem_out_q <= aid_rem_t'(rem_q[1] + Modulus);
    end else if (high) begin
      quot_q <= 33'(est_q[3] + est_t'(1));
      rem_out_q <= aid_rem_t'(rem_q[1] - Modulus);
    end else begin
      quot_q <= 33'(est_q[3]);
      rem_out_q <= aid_rem_t'(rem_q[1]);
    end
  end

  assign valid_o = out_valid_q;
  assign quot_o  = quot_q;
  assign rem_o   = rem_out_q;
  assign tag_o   = tag_q;

  `HWK_ASSERT_KNOWN(valid_known_a, {busy_q, pending_q, stage_q, out_valid_q}, clk_i, rst_ni)
  `HWK_ASSERT(one_at_a_time_a, valid_i |-> !busy_q, clk_i, rst_ni)
  `HWK_ASSERT(one_step_a, stage_q[Done] |-> (rem_q[1] >= -Modulus) && (rem_q[1] < 2 * Modulus),
              clk_i, rst_ni)

endmodule
