`include "hwk_assert.svh"

module hwk_disc_cordic
  import hwk_pkg::*;
  import hwk_disc_pkg::*;
#(
    parameter int unsigned TagW = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  vec_t             x_i,
    input  vec_t             y_i,
    input  logic  [TagW-1:0] tag_i,
    output logic             valid_o,
    output disc_t            angle_o,
    output mag_t             mag_o,
    output logic  [TagW-1:0] tag_o
);

  typedef logic signed [CordicW-1:0] work_t;

  localparam logic [AngleW-1:0] AngleRound = 24'd128;
  localparam int unsigned HalfW = CordicW / 2;
  localparam int unsigned HighW = CordicW - HalfW;
  localparam int unsigned Stages = 2 * CordicIters;

  // an add split at half width, with the low half done and the carry and high operands held
  typedef struct packed {
    logic [HalfW-1:0] low;
    logic             carry;
    logic [HighW-1:0] a;
    logic [HighW-1:0] b;
  } half_sum_t;

  function automatic half_sum_t add_low(work_t a, work_t b, logic carry_in);
    half_sum_t sum;
    {sum.carry, sum.low} = {1'b0, a[HalfW-1:0]} + {1'b0, b[HalfW-1:0]} + (HalfW + 1)'(carry_in);
    sum.a = a[CordicW-1:HalfW];
    sum.b = b[CordicW-1:HalfW];
    return sum;
  endfunction

  function automatic work_t add_high(half_sum_t sum);
    return {sum.a + sum.b + HighW'(sum.carry), sum.low};
  endfunction

  logic [Stages:0] valid_q;
  work_t x_q[CordicIters+1];
  work_t y_q[CordicIters+1];
  logic [AngleW-1:0] z_q[CordicIters+1];
  logic [TagW-1:0] tag_q[CordicIters+1];
  half_sum_t x_half_q[CordicIters];
  half_sum_t y_half_q[CordicIters];
  logic [AngleW-1:0] z_half_q[CordicIters];
  logic [TagW-1:0] tag_half_q[CordicIters];
  logic out_valid_q;
  disc_t angle_q;
  mag_t mag_q;
  logic [TagW-1:0] out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[Stages-1:0], valid_i};
      out_valid_q <= valid_q[Stages];
    end
  end

  // pre-rotation into the right half-plane
  always_ff @(posedge clk_i) begin
    if (x_i[VecW-1]) begin
      x_q[0] <= -(CordicW'(x_i) <<< 2);
      y_q[0] <= -(CordicW'(y_i) <<< 2);
      z_q[0] <= AngleW'(1) << (AngleW - 1);
    end else begin
      x_q[0] <= CordicW'(x_i) <<< 2;
      y_q[0] <= CordicW'(y_i) <<< 2;
      z_q[0] <= '0;
    end
    tag_q[0] <= tag_i;
  end

  // iterations over two stages each, the 38-bit adds split with the carry registered
  for (genvar i = 0; i < CordicIters; i++) begin : g_iter
    always_ff @(posedge clk_i) begin
      if (!y_q[i][CordicW-1]) begin
        x_half_q[i] <= add_low(x_q[i], y_q[i] >>> i, 1'b0);
        y_half_q[i] <= add_low(y_q[i], ~(x_q[i] >>> i), 1'b1);
        z_half_q[i] <= z_q[i] + AtanTable[i];
      end else begin
        x_half_q[i] <= add_low(x_q[i], ~(y_q[i] >>> i), 1'b1);
        y_half_q[i] <= add_low(y_q[i], x_q[i] >>> i, 1'b0);
        z_half_q[i] <= z_q[i] - AtanTable[i];
      end
      tag_half_q[i] <= tag_q[i];
    end

    always_ff @(posedge clk_i) begin
      x_q[i+1]   <= add_high(x_half_q[i]);
      y_q[i+1]   <= add_high(y_half_q[i]);
      z_q[i+1]   <= z_half_q[i];
      tag_q[i+1] <= tag_half_q[i];
    end
  end

  // round the angle to 2^-16 cycle
  always_ff @(posedge clk_i) begin
    angle_q <= $signed(DiscW'((z_q[CordicIters] + AngleRound) >> (AngleW - DiscW)));
    mag_q <= mag_t'(x_q[CordicIters]);
    out_tag_q <= tag_q[CordicIters];
  end

  assign valid_o = out_valid_q;
  assign angle_o = angle_q;
  assign mag_o   = mag_q;
  assign tag_o   = out_tag_q;

  `HWK_ASSERT_KNOWN(valid_known_a, valid_q, clk_i, rst_ni)
  `HWK_ASSERT(mag_positive_a, out_valid_q |-> !mag_q[MagW-1], clk_i, rst_ni)

endmodule
