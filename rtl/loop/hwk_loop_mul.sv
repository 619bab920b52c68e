`include "hwk_assert.svh"

module hwk_loop_mul #(
    parameter  int unsigned AW = 16,
    parameter  int unsigned BW = 16,
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic signed [AW-1:0] a_i,
    input  logic signed [BW-1:0] b_i,
    output logic                 valid_o,
    output logic signed [PW-1:0] p_o
);

  localparam int unsigned LowW = BW / 2;
  localparam int unsigned HighW = BW - LowW;

  logic [2:0] valid_q;
  logic signed [AW-1:0] a_q;
  logic signed [BW-1:0] b_q;
  logic signed [AW+LowW:0] low_q;
  logic signed [AW+HighW-1:0] high_q;
  logic signed [PW-1:0] p_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  // operands, partial products, sum
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
    low_q <= (AW + LowW + 1)'(a_q) * (AW + LowW + 1)'($signed({1'b0, b_q[LowW-1:0]}));
    high_q <= (AW + HighW)'(a_q) * (AW + HighW)'($signed(b_q[BW-1:LowW]));
    p_q <= (PW'(high_q) <<< LowW) + PW'(low_q);
  end

  assign valid_o = valid_q[2];
  assign p_o = p_q;

  `HWK_ASSERT_KNOWN(valid_known_a, valid_q, clk_i, rst_ni)

endmodule
