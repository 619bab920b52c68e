package hwk_lock_pkg;

  import hwk_pkg::*;

  localparam int unsigned ScaledW = 16;
  localparam int unsigned PowerW = 32;
  localparam int unsigned MomentW = 22;
  localparam int unsigned MomentShift = 10;
  localparam int unsigned Sum2W = 32;
  localparam int unsigned Sum4W = 53;
  localparam int unsigned SpanW = 32;
  localparam int unsigned CountW = 11;
  localparam int unsigned WinW = 4;
  localparam int unsigned MaxWin = 10;
  localparam int unsigned BinW = 8;
  localparam int unsigned NumBins = CaPeriodsPerBit;
  localparam int unsigned BinIndexW = 5;
  localparam int unsigned TotalW = 16;
  localparam int unsigned RunW = 8;
  localparam int unsigned LogW = 15;
  localparam int unsigned LowCountW = 4;
  localparam int unsigned SlotW = 4;
  localparam int unsigned CnMantW = 20;
  localparam int unsigned CnExpW = 5;
  localparam int unsigned CnPartW = CnMantW;

  typedef logic signed [ScaledW-1:0] scaled_t;
  typedef logic [BinW-1:0] bin_t;
  typedef logic [BinIndexW-1:0] bin_index_t;
  typedef logic [Cn0W-1:0] cn0_t;
  typedef logic [LowCountW-1:0] low_count_t;
  typedef logic [SlotW-1:0] slot_t;

  // per-channel state held in the ram
  typedef struct packed {
    bin_t [NumBins-1:0]       hist;
    logic [TotalW-1:0]        total;
    logic                     bit_sync;
    logic                     have_sample;
    logic [SpanW-1:0]         sample_prev;
    logic [Sum2W-1:0]         sum2;
    logic [Sum4W-1:0]         sum4;
    logic [SpanW-1:0]         span;
    logic [CountW-1:0]        count;
    logic signed [PowerW-1:0] diff_filt;
    logic [PowerW-1:0]        pow_filt;
    lock_state_e              state;
    logic [RunW-1:0]          run;
    logic [RunW-1:0]          loss;
    logic                     started;
    chan_mode_e               mode_prev;
    logic                     was_pll;
    disc_t                    phase_err_prev;
    scaled_t                  i_prev;
    scaled_t                  q_prev;
    period_count_t            period_prev;
  } chan_state_t;

  localparam int unsigned ChanStateW = $bits(chan_state_t);

  localparam int unsigned IqShiftW = 5;
  localparam int unsigned IqExtraW = 4;
  localparam int unsigned DumpShiftW = IqShiftW + 1;

  typedef logic [DumpShiftW-1:0] dump_shift_t;

  // register fields
  typedef struct packed {
    logic [IqShiftW-1:0] iq_shift;
    logic [IqExtraW-1:0] iq_extra_l2;
    logic [IqExtraW-1:0] iq_extra_sync;
    logic [7:0]          pli_frac;
    logic [3:0]          pli_shift;
    logic [RunW-1:0]     pll_on;
    logic [RunW-1:0]     pll_off;
    logic [WinW-1:0]     cn0_win;
    cn0_t                code_on;
    cn0_t                code_off;
    low_count_t          code_count;
    logic [15:0]         slip_thr;
    logic [TotalW-1:0]   bs_min;
    bin_t                bs_margin;
    int_len_t            bs_int_len;
  } lock_cfg_t;

  // c/n0 and code lock of a channel, in a ram of their own
  typedef struct packed {
    cn0_t       cn0;
    logic       code_lock;
    low_count_t low_count;
    logic       fresh;
  } code_state_t;

  localparam int unsigned CodeStateW = $bits(code_state_t);

  // cl handover
  localparam int unsigned NumL2Channels = NumChannels - NumL1Channels;
  localparam int unsigned L2IndexW = 5;
  localparam int unsigned HypW = 7;
  localparam int unsigned HoCountW = 5;
  localparam int unsigned SearchPeriods = 19;
  localparam int unsigned VerifyOffset = 20;
  localparam int unsigned HoShiftW = 4;

  typedef logic [L2IndexW-1:0] l2_index_t;
  typedef logic [HypW-1:0] hyp_t;

  typedef enum logic [2:0] {
    HoIdle     = 3'd0,
    HoSearch   = 3'd1,
    HoVerify   = 3'd2,
    HoTakeover = 3'd3,
    HoTrack    = 3'd4,
    HoFailed   = 3'd5
  } ho_phase_e;

  typedef struct packed {
    logic                enable;
    logic [HoShiftW-1:0] verify_periods;
    logic [HoShiftW-1:0] cm_shift;
    logic [HoShiftW-1:0] runner_shift;
  } ho_cfg_t;

  typedef struct packed {
    ho_phase_e phase;
    logic      pass;
    hyp_t      hyp;
  } ho_status_t;

  typedef ho_status_t [NumL2Channels-1:0] ho_status_vec_t;

  // per-channel sequencer state held in the ram
  typedef struct packed {
    ho_phase_e           phase;
    logic                pass;
    logic                allowed;
    logic [HoCountW-1:0] count;
    logic [PowerW-1:0]   best;
    logic [PowerW-1:0]   runner;
    hyp_t                hyp;
    lfsr_state_t         base;
    lfsr_state_t         verify_state;
    period_count_t       verify_index;
    lfsr_state_t         reset_state;
  } ho_chan_t;

  localparam int unsigned HoChanW = $bits(ho_chan_t);

  // one dump into the sequencer
  typedef struct packed {
    channel_t                chan;
    chan_mode_e              mode;
    period_count_t           period;
    logic                    code_lock;
    lock_state_e             state;
    iq_t                     prompt;
    iq_t [NumSearchArms-1:0] arms;
  } ho_in_t;

  // control-context changes of one dump
  typedef struct packed {
    channel_t      chan;
    logic          mode_valid;
    chan_mode_e    mode;
    logic          load_valid;
    logic          take;
    cl_load_t      cl_load;
    ho_status_t    status;
    logic          step_valid;
    carr_rate_t    carr_step;
    period_count_t period_adj;
  } ho_out_t;

endpackage
