package hwk_meas_pkg;
  import hwk_pkg::*;

  // register offsets
  localparam logic [RegAddrW-1:0] EpochPeriodAddr = 16'h0600;
  localparam logic [RegAddrW-1:0] EpochStartLoAddr = 16'h0604;
  localparam logic [RegAddrW-1:0] EpochStartHiAddr = 16'h0608;
  localparam logic [RegAddrW-1:0] EpochCtrlAddr = 16'h060C;
  localparam logic [RegAddrW-1:0] EpochCountAddr = 16'h0610;
  localparam logic [RegAddrW-1:0] ViewSeqAddr = 16'h0614;
  localparam logic [RegAddrW-1:0] ViewBaseAddr = 16'h2000;
  localparam logic [RegAddrW-1:0] ViewEndAddr = 16'h29FF;

  // epoch period limits in samples
  localparam int unsigned EpochPeriodW = 24;
  localparam logic [EpochPeriodW-1:0] PeriodMin = 24'd163680;
  localparam logic [EpochPeriodW-1:0] PeriodMax = 24'd16368000;

  localparam int unsigned EpochCountW = 32;
  localparam int unsigned WordsPerRecord = RecordW / 32;

  typedef logic [EpochCountW-1:0] epoch_count_t;

  // latch buffer entry
  typedef struct packed {
    nco_state_t nco;
    nco_rates_t rates;
  } latch_entry_t;

  // back-end fields kept per channel
  typedef struct packed {
    chan_mode_e      mode;
    iq_t             prompt;
    lock_flags_t     lock;
    logic [Cn0W-1:0] cn0;
    ho_report_t      handover;
  } field_entry_t;

  // record words
  typedef struct packed {
    logic [31:0]  zero;
    epoch_count_t number;
  } rec_word7_t;

  typedef struct packed {
    logic [16:0] zero_hi;
    ho_report_t  handover;
    logic [1:0]  zero_34;
    lock_state_e lock_state;
    logic        zero_31;
    logic        sample_loss;
    logic        overrun;
    logic        slip;
    logic        bit_sync;
    logic        code_lock;
    logic        phase_lock;
    logic        valid;
    generation_t gen;
    logic [4:0]  zero_11;
    chan_mode_e  mode;
    logic [1:0]  zero_6;
    channel_t    chan;
  } rec_word6_t;

  typedef struct packed {
    logic [Cn0W-1:0] cn0;
    logic [2:0]      zero_45;
    int_len_t        int_len;
    logic            aid_en;
    aid_rem_t        aid_r;
    carr_rate_t      aid_q;
  } rec_word5_t;

  typedef struct packed {
    logic          zero_63;
    aid_rem_t      aid_rem;
    logic          zero_55;
    period_count_t code_period;
    logic          zero_47;
    chip_count_t   code_chip;
    phase_frac_t   code_frac;
  } rec_word2_t;

  typedef struct packed {
    rec_word7_t    w7;
    rec_word6_t    w6;
    logic [63:0]   w5;
    logic [63:0]   w4;
    logic [63:0]   w3;
    logic [63:0]   w2;
    logic [63:0]   w1;
    sample_index_t w0;
  } rec_layout_t;

endpackage
