`include "hwk_assert.svh"

module hwk_lock_mul #(
    parameter  int unsigned AW     = 16,
    parameter  int unsigned BW     = 16,
    parameter  int unsigned Slices = 2,
    localparam int unsigned PW     = AW + BW
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic signed [AW-1:0] a_i,
    input  logic signed [BW-1:0] b_i,
    output logic signed [PW-1:0] p_o
);

  localparam int unsigned SliceW = BW / Slices;
  localparam int unsigned TopW = BW - (Slices - 1) * SliceW;
  localparam int unsigned LowProductW = AW + SliceW + 1;
  localparam int unsigned TopProductW = AW + TopW;

  logic signed [AW-1:0] a_q;
  logic signed [BW-1:0] b_q;
  logic signed [PW-1:0] part_q[Slices];
  logic signed [PW-1:0] p_q;

  // operands
  always_ff @(posedge clk_i) begin
    a_q <= a_i;
    b_q <= b_i;
  end

  // partial products over the slices of b, the top slice signed
  for (genvar s = 0; s < Slices - 1; s++) begin : g_low
    always_ff @(posedge clk_i) begin
      part_q[s] <= PW'(LowProductW'(a_q) * LowProductW'($signed({1'b0, b_q[s*SliceW+:SliceW]}))) <<<
          (s * SliceW);
    end
  end

  always_ff @(posedge clk_i) begin
    part_q[Slices-1] <= PW'(TopProductW'(a_q) * TopProductW'($signed(b_q[BW-1-:TopW]))) <<<
        ((Slices - 1) * SliceW);
  end

  // sum
  logic signed [PW-1:0] sum_d;

  always_comb begin
    sum_d = '0;
    for (int unsigned s = 0; s < Slices; s++) begin
      sum_d = sum_d + part_q[s];
    end
  end

  always_ff @(posedge clk_i) begin
    p_q <= sum_d;
  end

  assign p_o = p_q;

  `HWK_ASSERT(product_a, p_o == PW'($past(a_i, 3)) * PW'($past(b_i, 3)), clk_i, rst_ni)

endmodule
