package hwk_disc_pkg;

  localparam int unsigned VecW = 33;
  localparam int unsigned CordicW = 38;
  localparam int unsigned AngleW = 24;
  localparam int unsigned CordicIters = 16;
  localparam int unsigned CordicUnits = 4;
  localparam int unsigned MagW = CordicW;
  localparam int unsigned SumW = MagW + 2;
  localparam int unsigned QuotW = 16;

  typedef logic signed [VecW-1:0] vec_t;
  typedef logic [MagW-1:0] mag_t;

  // round(2^24 atan(2^-i) / 2 pi)
  localparam logic [AngleW-1:0] AtanTable[CordicIters] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81
  };

endpackage
