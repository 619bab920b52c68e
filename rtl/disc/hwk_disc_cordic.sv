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
  localparam int unsigned Laps = CordicIters / CordicUnits;
  localparam int unsigned LapW = $clog2(Laps);

  typedef struct packed {
    logic [LapW-1:0]   lap;
    work_t             x;
    work_t             y;
    logic [AngleW-1:0] z;
    logic [TagW-1:0]   tag;
  } pass_t;

  // Passes circulate CordicUnits stages Laps times. A pass that enters holds the first stage
  // every CordicUnits cycles, so no other pass may enter CordicUnits, 2 CordicUnits or
  // 3 CordicUnits cycles after it. Four passes in consecutive cycles always meet that.
  logic [CordicUnits-1:0] valid_q;
  pass_t stage_q[CordicUnits];
  pass_t step[CordicUnits];
  pass_t entry;
  logic back;
  logic final_valid_q;
  work_t final_x_q;
  logic [AngleW-1:0] final_z_q;
  logic [TagW-1:0] final_tag_q;
  logic out_valid_q;
  disc_t angle_q;
  mag_t mag_q;
  logic [TagW-1:0] out_tag_q;

  // one iteration per unit, i = CordicUnits lap + u
  for (genvar u = 0; u < CordicUnits; u++) begin : g_unit
    work_t x_shift;
    work_t y_shift;
    logic [AngleW-1:0] angle;

    always_comb begin
      x_shift = stage_q[u].x;
      y_shift = stage_q[u].y;
      angle   = '0;
      for (int unsigned lap = 0; lap < Laps; lap++) begin
        if (32'(stage_q[u].lap) == lap) begin
          x_shift = stage_q[u].x >>> (CordicUnits * lap + u);
          y_shift = stage_q[u].y >>> (CordicUnits * lap + u);
          angle   = AtanTable[CordicUnits*lap+u];
        end
      end
    end

    always_comb begin
      step[u] = stage_q[u];
      if (!stage_q[u].y[CordicW-1]) begin
        step[u].x = stage_q[u].x + y_shift;
        step[u].y = stage_q[u].y - x_shift;
        step[u].z = stage_q[u].z + angle;
      end else begin
        step[u].x = stage_q[u].x - y_shift;
        step[u].y = stage_q[u].y + x_shift;
        step[u].z = stage_q[u].z - angle;
      end
    end
  end

  assign back = valid_q[CordicUnits-1] && (stage_q[CordicUnits-1].lap != LapW'(Laps - 1));

  // pre-rotation into the right half-plane
  always_comb begin
    entry = '0;
    entry.tag = tag_i;
    if (x_i[VecW-1]) begin
      entry.x = -(CordicW'(x_i) <<< 2);
      entry.y = -(CordicW'(y_i) <<< 2);
      entry.z = AngleW'(1) << (AngleW - 1);
    end else begin
      entry.x = CordicW'(x_i) <<< 2;
      entry.y = CordicW'(y_i) <<< 2;
      entry.z = '0;
    end
  end

  // ring valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      final_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q <= {valid_q[CordicUnits-2:0], valid_i || back};
      final_valid_q <= valid_q[CordicUnits-1] && !back;
      out_valid_q <= final_valid_q;
    end
  end

  // ring data
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      stage_q[0] <= entry;
    end else begin
      stage_q[0] <= step[CordicUnits-1];
      stage_q[0].lap <= step[CordicUnits-1].lap + 1'b1;
    end
    for (int unsigned u = 1; u < CordicUnits; u++) begin
      stage_q[u] <= step[u-1];
    end
    final_x_q   <= step[CordicUnits-1].x;
    final_z_q   <= step[CordicUnits-1].z;
    final_tag_q <= step[CordicUnits-1].tag;
  end

  // round the angle to 2^-16 cycle
  always_ff @(posedge clk_i) begin
    angle_q   <= $signed(DiscW'((final_z_q + AngleRound) >> (AngleW - DiscW)));
    mag_q     <= mag_t'(final_x_q);
    out_tag_q <= final_tag_q;
  end

  assign valid_o = out_valid_q;
  assign angle_o = angle_q;
  assign mag_o   = mag_q;
  assign tag_o   = out_tag_q;

  `HWK_ASSERT(ring_slot_free_a, valid_i |-> !back, clk_i, rst_ni)
  `HWK_ASSERT(mag_positive_a, out_valid_q |-> !mag_q[MagW-1], clk_i, rst_ni)

endmodule
