package hwk_loop_pkg;

  import hwk_pkg::*;

  // coefficients
  localparam int unsigned NumCoefSets = 8;
  localparam int unsigned CoefSetW = 3;
  localparam int unsigned NumGains = 7;
  localparam int unsigned GainW = 16;
  localparam int unsigned ShiftW = 5;

  typedef enum logic [2:0] {
    GainC1 = 3'd0,
    GainC2 = 3'd1,
    GainC3 = 3'd2,
    GainF2 = 3'd3,
    GainF3 = 3'd4,
    GainD1 = 3'd5,
    GainD2 = 3'd6
  } gain_e;

  typedef struct packed {
    logic [ShiftW-1:0]       shift;
    logic signed [GainW-1:0] value;
  } coef_t;

  typedef coef_t [NumGains-1:0] coef_set_t;

  // loop state
  localparam int unsigned WideW = 48;
  localparam int unsigned AccelW = 32;
  localparam int unsigned ErrScaledW = 22;
  localparam int unsigned L2DumpMs = 20;

  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [AccelW-1:0] accel_t;

  typedef struct packed {
    logic       prev_valid;
    iq_t        prev;
    accel_t     accel;
    wide_t      freq;
    wide_t      code;
    carr_rate_t rate;
  } loop_state_t;

  localparam int unsigned LoopStateW = $bits(loop_state_t);

  // carrier aiding of the code rate
  localparam int unsigned AidScaleW = 23;
  localparam logic [AidScaleW-1:0] AidScaleL1 = 23'd2788940;
  localparam logic [AidScaleW-1:0] AidScaleL2 = 23'd3579139;
  localparam code_rate_t CodeRateNominal = 32'h1000_0000;

endpackage
