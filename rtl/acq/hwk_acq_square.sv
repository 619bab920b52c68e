module hwk_acq_square #(
    parameter  int unsigned W  = 16,
    localparam int unsigned PW = 2 * W
) (
    input  logic                 clk_i,
    input  logic signed [ W-1:0] a_i,
    output logic signed [PW-1:0] p_o
);

  localparam int unsigned HalfW = W / 2;

  logic signed [    W-1:0] a_q;
  logic signed [HalfW-1:0] high;
  logic        [HalfW-1:0] low;
  logic        [    W-1:0] high_sq_q;
  logic        [    W-1:0] low_sq_q;
  logic signed [      W:0] cross_q;
  logic signed [   PW-1:0] p_q;

  assign high = a_q[W-1:HalfW];
  assign low  = a_q[HalfW-1:0];

  // The square of (h 2^k + l) is h^2 2^2k + h l 2^(k+1) + l^2, and h^2 and l^2 do not overlap,
  // so three half-width products and one add replace the full-width product.
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    high_sq_q <= W'($signed(W'(high)) * $signed(W'(high)));
    low_sq_q <= W'(low) * W'(low);
    cross_q <= (W + 1)'(high) * $signed({1'b0, low});
    p_q <= $signed({high_sq_q, low_sq_q}) + (PW'(cross_q) <<< (HalfW + 1));
  end

  assign p_o = p_q;

endmodule
