module hwk_acq_mul #(
    parameter  int unsigned AW = 16,
    parameter  int unsigned BW = 16,
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk_i,
    input  logic signed [AW-1:0] a_i,
    input  logic signed [BW-1:0] b_i,
    output logic signed [PW-1:0] p_o
);

  localparam int unsigned LowW = BW / 2;
  localparam int unsigned HighW = BW - LowW;

  logic signed [      AW-1:0] a_q;
  logic signed [      BW-1:0] b_q;
  logic signed [   AW+LowW:0] low_q;
  logic signed [AW+HighW-1:0] high_q;
  logic signed [      PW-1:0] p_q;

  // operands, split partial products, sum
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
    low_q <= (AW + LowW + 1)'(a_q) * (AW + LowW + 1)'($signed({1'b0, b_q[LowW-1:0]}));
    high_q <= (AW + HighW)'(a_q) * (AW + HighW)'($signed(b_q[BW-1:LowW]));
    p_q <= (PW'(high_q) <<< LowW) + PW'(low_q);
  end

  assign p_o = p_q;

endmodule
