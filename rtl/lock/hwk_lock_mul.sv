`include "hwk_assert.svh"

module hwk_lock_mul #(
    parameter  int unsigned AW = 16,
    parameter  int unsigned BW = 16,
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic signed [AW-1:0] a_i,
    input  logic signed [BW-1:0] b_i,
    output logic signed [PW-1:0] p_o
);

  localparam int unsigned LowW = BW / 2;
  localparam int unsigned HighW = BW - LowW;

  logic signed [AW-1:0] a_q;
  logic signed [BW-1:0] b_q;
  logic signed [AW+LowW:0] low_q;
  logic signed [AW+HighW-1:0] high_q;
  logic signed [PW-1:0] p_q;

  // operands
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
  end

  // partial products over the two halves of b
  always_ff @(posedge clk_i) begin
    low_q  <= (AW + LowW + 1)'(a_q) * (AW + LowW + 1)'($signed({1'b0, b_q[LowW-1:0]}));
    high_q <= (AW + HighW)'(a_q) * (AW + HighW)'($signed(b_q[BW-1:LowW]));
  end

  // sum
  always_ff @(posedge clk_i) begin
    p_q <= (PW'(high_q) <<< LowW) + PW'(low_q);
  end

  assign p_o = p_q;

  `HWK_ASSERT(product_a, p_o == PW'($past(a_i, 3)) * PW'($past(b_i, 3)), clk_i, rst_ni)

endmodule
