package hwk_pkg;

  // time base
  localparam int unsigned SampleIndexW = 64;
  localparam int unsigned BlockSamples = 256;
  localparam int unsigned OffsetW = 8;
  localparam int unsigned BlockW = SampleIndexW - OffsetW;
  localparam int unsigned BlockTagW = 16;
  localparam int unsigned RingBlocks = 128;
  localparam int unsigned RingBlockW = 7;
  localparam int unsigned RingMarginBlocks = 126;
  localparam int unsigned VisitBeats = BlockSamples / 2;

  typedef logic [SampleIndexW-1:0] sample_index_t;
  typedef logic [BlockW-1:0] block_t;
  typedef logic [BlockTagW-1:0] block_tag_t;
  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [RingBlockW-1:0] ring_block_t;

  // channels
  localparam int unsigned NumChannels = 40;
  localparam int unsigned NumL1Channels = 20;
  localparam int unsigned ChannelW = 6;
  localparam int unsigned GenerationW = 8;

  typedef logic [ChannelW-1:0] channel_t;
  typedef logic [GenerationW-1:0] generation_t;
  typedef logic [NumChannels-1:0] channel_mask_t;

  typedef enum logic [2:0] {
    ModeOff      = 3'd0,
    ModeCa       = 3'd1,
    ModeCm       = 3'd2,
    ModeClSearch = 3'd3,
    ModeClVerify = 3'd4,
    ModeCl       = 3'd5
  } chan_mode_e;

  typedef enum logic {
    BandL1 = 1'b0,
    BandL2 = 1'b1
  } band_e;

  // samples
  localparam int unsigned SampleCodeW = 4;

  typedef logic signed [SampleCodeW-1:0] sample_code_t;

  typedef struct packed {
    sample_code_t i;
    sample_code_t q;
  } sample_t;

  typedef struct packed {
    sample_t l1;
    sample_t l2;
  } band_pair_t;

  typedef struct packed {
    sample_t second;
    sample_t first;
  } sample_duo_t;

  typedef struct packed {
    band_e       band;
    ring_block_t ring_block;
  } ring_req_t;

  // code definitions
  localparam int unsigned CaLength = 1023;
  localparam int unsigned CaPeriodsPerBit = 20;
  localparam int unsigned CmLength = 10230;
  localparam int unsigned L2CompositeLength = 2 * CmLength;
  localparam int unsigned CmPeriodsPerCl = 75;
  localparam int unsigned ClLength = CmLength * CmPeriodsPerCl;
  localparam int unsigned LfsrW = 27;
  localparam int unsigned GoldW = 10;
  localparam int unsigned MaxPrn = 37;
  localparam int unsigned ChipW = 15;
  localparam int unsigned PeriodW = 7;
  localparam int unsigned AidModulus = 77;
  localparam int unsigned AidNumerator = 60;
  localparam int unsigned AidRemW = 7;

  typedef logic [LfsrW-1:0] lfsr_state_t;
  typedef logic [GoldW-1:0] gold_state_t;
  typedef logic [ChipW-1:0] chip_count_t;
  typedef logic [PeriodW-1:0] period_count_t;
  typedef logic [AidRemW-1:0] aid_rem_t;

  // nco formats
  typedef logic signed [31:0] carr_rate_t;
  typedef logic [31:0] code_rate_t;
  typedef logic [31:0] phase_frac_t;
  typedef logic [31:0] cycle_count_t;

  localparam int unsigned SpacingW = 12;
  localparam int unsigned IntLenW = 5;

  typedef logic [SpacingW-1:0] spacing_t;
  typedef logic [IntLenW-1:0] int_len_t;

  // arms
  localparam int unsigned NumArms = 5;
  localparam int unsigned NumSlots = 2;
  localparam int unsigned AccW = 32;

  typedef enum logic [2:0] {
    ArmVeryEarly = 3'd0,
    ArmEarly     = 3'd1,
    ArmPrompt    = 3'd2,
    ArmLate      = 3'd3,
    ArmVeryLate  = 3'd4
  } arm_e;

  typedef enum logic {
    SlotCm = 1'b0,
    SlotCl = 1'b1
  } slot_e;

  typedef struct packed {
    logic signed [AccW-1:0] i;
    logic signed [AccW-1:0] q;
  } iq_t;

  typedef iq_t [NumSlots-1:0] arm_acc_t;
  typedef arm_acc_t [NumArms-1:0] acc_t;

  // control context
  typedef struct packed {
    carr_rate_t carr_rate;
    code_rate_t code_rate;
    logic       aid_en;
    carr_rate_t aid_q;
    aid_rem_t   aid_r;
    int_len_t   int_len;
  } nco_rates_t;

  localparam int unsigned NumSearchArms = 4;

  typedef struct packed {
    logic [NumSearchArms-1:0]        valid;
    period_count_t                   period;
    lfsr_state_t [NumSearchArms-1:0] state;
  } cl_load_t;

  typedef struct packed {
    logic          valid;
    block_tag_t    block;
    carr_rate_t    carr_step;
    period_count_t period_adj;
  } nco_step_t;

  localparam int unsigned CtlCtxW = 512;

  typedef struct packed {
    logic [2:0]  spare;
    logic        cl_take;
    logic        hold;
    generation_t gen;
    chan_mode_e  mode;
    logic [5:0]  prn;
    logic [1:0]  coef_set;
    spacing_t    early_spacing;
    spacing_t    very_early_spacing;
    nco_rates_t  cur;
    logic        pend_valid;
    block_tag_t  pend_block;
    nco_rates_t  pend;
    nco_step_t   step;
    cl_load_t    cl_load;
    lfsr_state_t cm_reset;
    lfsr_state_t cl_reset;
  } ctl_ctx_t;

  // dynamic context
  localparam int unsigned DynCtxW = 1024;
  localparam int unsigned CodeGenW = 258;

  typedef struct packed {
    cycle_count_t  carr_int;
    phase_frac_t   carr_frac;
    aid_rem_t      aid_rem;
    period_count_t code_period;
    chip_count_t   code_chip;
    phase_frac_t   code_frac;
  } nco_state_t;

  typedef struct packed {
    logic                fresh;
    nco_state_t          nco;
    logic [CodeGenW-1:0] code_gen;
    acc_t                acc;
  } dyn_ctx_t;

  // install format of code_gen: staged generator states in the low bits
  localparam int unsigned CodeStateAW = 27;

  typedef struct packed {
    lfsr_state_t state_b;
    lfsr_state_t state_a;
  } staged_code_t;

  // scheduler to correlator
  typedef struct packed {
    logic     marker;
    channel_t chan;
    block_t   block;
    logic     epoch_valid;
    offset_t  epoch_offset;
    logic     snap_valid;
    offset_t  snap_offset;
    ctl_ctx_t ctl;
    dyn_ctx_t dyn;
  } visit_t;

  // correlator to scheduler
  typedef struct packed {
    channel_t    chan;
    generation_t gen;
    block_t      block;
    logic        dumped;
    dyn_ctx_t    dyn;
  } writeback_t;

  // correlator to back end
  typedef enum logic [1:0] {
    EntryDump   = 2'd0,
    EntryEpoch  = 2'd1,
    EntryMarker = 2'd2
  } be_entry_kind_e;

  typedef struct packed {
    be_entry_kind_e kind;
    channel_t       chan;
    generation_t    gen;
    block_t         block;
    offset_t        offset;
    period_count_t  period;
  } be_entry_t;

  // latches
  typedef enum logic {
    LatchEpoch    = 1'b0,
    LatchSnapshot = 1'b1
  } latch_kind_e;

  typedef struct packed {
    latch_kind_e           kind;
    channel_t              chan;
    generation_t           gen;
    sample_index_t sample;
    nco_state_t            nco;
    nco_rates_t            rates;
  } latch_t;

  // back end to scheduler
  typedef struct packed {
    channel_t    chan;
    generation_t gen;
    ctl_ctx_t    ctl;
  } ctl_write_t;

  // scheduler to back end on install
  typedef struct packed {
    channel_t    chan;
    generation_t gen;
    block_tag_t  block;
    ctl_ctx_t    ctl;
  } install_t;

  // back end to measurement
  localparam int unsigned Cn0W = 16;

  typedef enum logic [1:0] {
    LockNone = 2'd0,
    LockFll  = 2'd1,
    LockPll  = 2'd2
  } lock_state_e;

  typedef struct packed {
    logic phase_lock;
    logic code_lock;
    logic bit_sync;
    logic slip;
    lock_state_e state;
  } lock_flags_t;

  typedef struct packed {
    logic [6:0] hyp;
    logic       pass;
    logic [2:0] state;
  } ho_report_t;

  typedef struct packed {
    channel_t        chan;
    generation_t     gen;
    chan_mode_e      mode;
    iq_t             prompt;
    lock_flags_t     lock;
    logic [Cn0W-1:0] cn0;
    ho_report_t      handover;
  } epoch_fields_t;

  // back end to lock and sync, one per dump
  localparam int unsigned DiscW = 16;

  typedef logic signed [DiscW-1:0] disc_t;

  typedef struct packed {
    channel_t      chan;
    chan_mode_e    mode;
    block_t        block;
    offset_t       offset;
    period_count_t period;
    iq_t           prompt;
    disc_t         phase_err;
    disc_t         code_err;
  } lock_in_t;

  typedef struct packed {
    channel_t        chan;
    lock_flags_t     flags;
    logic [Cn0W-1:0] cn0;
    logic            align_valid;
    period_count_t   period_adj;
    int_len_t        int_len;
  } lock_out_t;

  // record stream to the dma writer
  localparam int unsigned RecordW = 512;

  typedef enum logic {
    RingMeas = 1'b0,
    RingAcq  = 1'b1
  } ring_e;

  typedef logic [RecordW-1:0] record_t;

  // local register bus
  localparam int unsigned RegAddrW = 16;

  typedef struct packed {
    logic                valid;
    logic                write;
    logic [RegAddrW-1:0] addr;
    logic [31:0]         wdata;
    logic [3:0]          wstrb;
  } reg_req_t;

  typedef struct packed {
    logic        ready;
    logic        error;
    logic [31:0] rdata;
  } reg_rsp_t;

  typedef enum int unsigned {
    RegSched = 0,
    RegSp    = 1,
    RegMeas  = 2,
    RegDma   = 3,
    RegBe    = 4,
    RegAcq   = 5
  } reg_target_e;

  localparam int unsigned NumRegTargets = 6;

  // interrupt causes
  localparam int unsigned IrqW = 16;

  typedef enum int unsigned {
    IrqOverrun       = 0,
    IrqSampleLoss    = 1,
    IrqFifoOverflow  = 2,
    IrqCommitRefused = 3,
    IrqEpoch         = 4,
    IrqMeasDrop      = 5,
    IrqAcqDrop       = 6,
    IrqMeasDmaErr    = 7,
    IrqAcqDmaErr     = 8,
    IrqAcqDone       = 9,
    IrqSlip          = 10
  } irq_cause_e;

  typedef logic [IrqW-1:0] irq_vec_t;

  // fft engine
  localparam int unsigned FftPoints = 2048;
  localparam int unsigned FftLanes = 4;
  localparam int unsigned FftWords = FftPoints / FftLanes;
  localparam int unsigned FftWordW = 9;
  localparam int unsigned FftStages = 11;
  localparam int unsigned FftDataW = 16;
  localparam int unsigned FftExpW = 6;
  localparam int unsigned FftTagW = 16;
  localparam int unsigned FftLatencyFrames = 4;
  localparam int unsigned FftLatency = FftLatencyFrames * FftWords;

  typedef logic signed [FftDataW-1:0] fft_data_t;

  typedef struct packed {
    fft_data_t re;
    fft_data_t im;
  } fft_cplx_t;

  typedef fft_cplx_t [FftLanes-1:0] fft_word_t;
  typedef logic [FftStages-1:0] fft_sched_t;
  typedef logic signed [FftExpW-1:0] fft_exp_t;

  typedef struct packed {
    logic               inverse;
    logic [FftTagW-1:0] tag;
  } fft_meta_t;

  // snapshot store, four 2.048 Msps samples per word
  localparam int unsigned SnapMs = 20;
  localparam int unsigned SnapSamplesPerMs = 2048;
  localparam int unsigned SnapSamples = SnapMs * SnapSamplesPerMs;
  localparam int unsigned SnapWords = SnapSamples / 4;
  localparam int unsigned SnapAddrW = 14;
  localparam int unsigned SnapReadLatency = 3;

  typedef logic [SnapAddrW-1:0] snap_addr_t;
  typedef sample_t [3:0] snap_word_t;

  typedef struct packed {
    band_e      band;
    snap_addr_t addr;
  } snap_rd_req_t;

  typedef struct packed {
    logic          valid;
    logic          capturing;
    logic          invalid;
    sample_index_t start;
  } snap_status_t;

  // block helpers
  function automatic block_t block_of(sample_index_t s);
    return block_t'(s >> OffsetW);
  endfunction

  function automatic logic block_at_or_after(block_tag_t b, block_tag_t eff);
    block_tag_t diff;
    diff = b - eff;
    return !diff[BlockTagW-1];
  endfunction

  function automatic logic [7:0] bit_reverse8(logic [7:0] value);
    logic [7:0] result;
    for (int k = 0; k < 8; k++) begin
      result[k] = value[7-k];
    end
    return result;
  endfunction

endpackage
