package hwk_acq_pkg;

  import hwk_pkg::*;

  // search limits
  localparam int unsigned MaxBins = 63;
  localparam int unsigned MaxMs = SnapMs;
  localparam int unsigned NumPrns = 32;
  localparam int unsigned BinW = 6;
  localparam int unsigned MsW = 5;
  localparam int unsigned PrnW = 6;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned GroupFrames = FftLatencyFrames;

  typedef logic [BinW-1:0] bin_t;
  typedef logic [MsW-1:0] ms_t;
  typedef logic [PrnW-1:0] prn_t;
  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [FftWordW-1:0] word_index_t;
  typedef logic [FftWordW+1:0] lag_t;

  // cm code positions: samples of the 20 ms cm period at 2.048 Msps
  localparam int unsigned CmPositions = 40960;
  localparam int unsigned CmPosW = 16;
  localparam int unsigned CmChipW = 14;
  localparam int unsigned CmSlotW = 15;
  localparam int unsigned CmFracW = 11;
  localparam int unsigned CmWidthW = 4;
  localparam int unsigned CmMaxWidthLog = 10;
  localparam int unsigned CmSegmentSamples = 1024;
  localparam int unsigned CmSegmentWords = CmSegmentSamples / FftLanes;
  localparam int unsigned CmChipLags = 4;

  typedef logic [CmPosW-1:0] cm_pos_t;
  typedef logic [CmChipW-1:0] cm_chip_t;
  typedef logic [CmSlotW-1:0] cm_slot_t;
  typedef logic [CmFracW-1:0] cm_frac_t;
  typedef logic [CmWidthW-1:0] cm_width_t;
  typedef logic [$clog2(NumL1Channels)-1:0] l1_chan_t;

  // reset schedules and scales
  localparam fft_sched_t SchedFwdReset = 11'b01010101011;
  localparam fft_sched_t SchedInvReset = 11'b11110101010;
  localparam shift_t ProdShiftReset = 5'd16;
  localparam int unsigned BinsReset = 21;
  localparam int unsigned MsReset = 10;
  localparam carr_rate_t StepReset = 32'sd1048576;

  // aligned powers sit this many bits below the reference frame's squares
  localparam int unsigned AlignHeadroom = 6;

  // the exponent sum of three frames needs seven bits
  localparam int unsigned ExpSumW = 7;
  typedef logic signed [ExpSumW-1:0] exp_sum_t;

  // code and signal frames carry their item in the fft tag
  typedef struct packed {
    logic     code;
    logic     first_ms;
    logic     last_ms;
    bin_t     bin;
    exp_sum_t exp_sum;
  } acq_tag_t;

  // search request
  typedef struct packed {
    band_e              band;
    logic               code_cm;
    logic [NumPrns-1:0] prns;
    carr_rate_t         centre;
    carr_rate_t         step;
    bin_t               bin_count;
    ms_t                ms;
    fft_sched_t         sched_fwd;
    fft_sched_t         sched_inv;
    shift_t             prod_shift;
    cm_chip_t           cm_start;
    cm_width_t          cm_width;
    logic               cm_from_l1;
    l1_chan_t           cm_chan;
    lfsr_state_t        cm_state;
  } acq_request_t;

  // cm window and doppler centre, from the host or from an l1 channel
  typedef struct packed {
    logic [3:0] status;
    cm_pos_t    start;
    cm_pos_t    anchor;
    cm_slot_t   slot;
    cm_frac_t   frac;
    carr_rate_t centre;
  } cm_window_t;

  // flags of the newest epoch fields of an l1 channel
  typedef struct packed {
    logic        seen;
    generation_t gen;
    logic        phase_lock;
    logic        bit_sync;
  } l1_flags_t;

  // one bin's peak search
  typedef struct packed {
    logic [31:0] peak;
    logic [31:0] second;
    logic [31:0] noise;
    lag_t        lag;
    bin_t        bin;
  } bin_result_t;

  // saturation seen on the way to the inverse frames
  typedef struct packed {
    logic prod_sat;
    logic fft_sat;
  } prod_flags_t;

  // register offsets
  localparam logic [RegAddrW-1:0] SnapRegEnd = 16'h10FF;
  localparam logic [RegAddrW-1:0] AcqStartAddr = 16'h1100;
  localparam logic [RegAddrW-1:0] AcqModeAddr = 16'h1104;
  localparam logic [RegAddrW-1:0] AcqPrnsAddr = 16'h1108;
  localparam logic [RegAddrW-1:0] AcqCentreAddr = 16'h110C;
  localparam logic [RegAddrW-1:0] AcqStepAddr = 16'h1110;
  localparam logic [RegAddrW-1:0] AcqBinsAddr = 16'h1114;
  localparam logic [RegAddrW-1:0] AcqLengthAddr = 16'h1118;
  localparam logic [RegAddrW-1:0] AcqSchedAddr = 16'h111C;
  localparam logic [RegAddrW-1:0] AcqShiftAddr = 16'h1120;
  localparam logic [RegAddrW-1:0] AcqStatusAddr = 16'h1124;
  localparam logic [RegAddrW-1:0] AcqCountAddr = 16'h1128;
  localparam logic [RegAddrW-1:0] AcqCyclesAddr = 16'h112C;
  localparam logic [RegAddrW-1:0] AcqLatchHeldAddr = 16'h1130;
  localparam logic [RegAddrW-1:0] AcqCmWindowAddr = 16'h1134;
  localparam logic [RegAddrW-1:0] AcqCmSourceAddr = 16'h1138;
  localparam logic [RegAddrW-1:0] AcqCmStateAddr = 16'h113C;
  localparam logic [RegAddrW-1:0] AcqResultAddr = 16'h1140;
  localparam logic [RegAddrW-1:0] AcqResultEnd = 16'h117C;
  localparam logic [RegAddrW-1:0] AcqLatchAddr = 16'h1200;
  localparam logic [RegAddrW-1:0] AcqLatchEnd = 16'h16FC;

  // record status
  localparam logic [3:0] StatusSearched = 4'd0;
  localparam logic [3:0] StatusNoLatch = 4'd1;
  localparam logic [3:0] StatusNoLock = 4'd2;
  localparam logic [3:0] StatusNoBitSync = 4'd3;

  // cm register fields
  localparam int unsigned CmLastChip = CmLength - 1;
  localparam cm_width_t CmWidthReset = cm_width_t'(CmMaxWidthLog);

endpackage
