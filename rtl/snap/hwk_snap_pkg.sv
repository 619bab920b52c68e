package hwk_snap_pkg;

  import hwk_pkg::*;

  localparam int unsigned NumBands = 2;

  // decimation by 1023/128
  localparam int unsigned DecimStep = 128;
  localparam int unsigned DecimModulus = 1023;
  localparam int unsigned DecimPhaseW = 10;
  localparam int unsigned SnapInputs = SnapSamples / DecimStep * DecimModulus;
  localparam int unsigned InputCountW = 19;
  localparam int unsigned OutputCountW = 16;

  localparam int unsigned ShiftW = 4;
  localparam int unsigned LevelW = SampleCodeW + 1;
  localparam int unsigned TableW = 8;
  localparam int unsigned ProductW = LevelW + TableW;
  localparam int unsigned MixW = ProductW + 1;
  localparam int unsigned SumW = 16;
  localparam int unsigned MultLatency = 3;

  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [InputCountW-1:0] input_count_t;
  typedef logic [OutputCountW-1:0] output_count_t;
  typedef logic [DecimPhaseW-1:0] decim_phase_t;
  typedef logic signed [MixW-1:0] mix_t;
  typedef logic signed [SumW-1:0] sum_t;

  typedef enum logic [2:0] {
    BandIdle  = 3'd0,
    BandArmed = 3'd1,
    BandRun   = 3'd2,
    BandDrain = 3'd3,
    BandHeld  = 3'd4
  } band_state_e;

  // register offsets
  localparam logic [RegAddrW-1:0] AddrStartLo = 16'h1000;
  localparam logic [RegAddrW-1:0] AddrStartHi = 16'h1004;
  localparam logic [RegAddrW-1:0] AddrShift = 16'h1008;
  localparam logic [RegAddrW-1:0] AddrRelease = 16'h100C;
  localparam logic [RegAddrW-1:0] AddrL1IfRate = 16'h1010;
  localparam logic [RegAddrW-1:0] AddrL2IfRate = 16'h1014;
  localparam logic [RegAddrW-1:0] AddrStatus = 16'h1018;
  localparam logic [RegAddrW-1:0] AddrL1StartLo = 16'h1020;
  localparam logic [RegAddrW-1:0] AddrL1StartHi = 16'h1024;
  localparam logic [RegAddrW-1:0] AddrL2StartLo = 16'h1028;
  localparam logic [RegAddrW-1:0] AddrL2StartHi = 16'h102C;

  localparam int unsigned BlockHiW = BlockW - 32;
  localparam int unsigned MaskLsb = 24;

endpackage
