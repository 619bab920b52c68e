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

  logic [CordicIters:0] valid_q;
  work_t x_q[CordicIters+1];
  work_t y_q[CordicIters+1];
  logic [AngleW-1:0] z_q[CordicIters+1];
  logic [TagW-1:0] tag_q[CordicIters+1];
  logic out_valid_q;
  disc_t angle_q;
  mag_t mag_q;
  logic [TagW-1:0] out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[CordicIters-1:0], valid_i};
      out_valid_q <= valid_q[CordicIters];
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

  // iterations, one per stage
  for (genvar i = 0; i < CordicIters; i++) begin : g_iter
    always_ff @(posedge clk_i) begin
      if (!y_q[i][CordicW-1]) begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + AtanTable[i];
      end else begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - AtanTable[i];
      end
      tag_q[i+1] <= tag_q[i];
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
