package hwk_be_pkg;

  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_lock_pkg::*;

  // queue
  localparam int unsigned QueueDepth = 96;
  localparam int unsigned MarkerDepth = 8;
  localparam int unsigned EntrySpacing = 16;

  // slot of the arithmetic part as the rephase of a dispatch into an empty back end reaches it,
  // so that the entry reaches the loop filter in slot 0
  localparam issue_slot_t ArithRephaseSlot = 4'd6;

  typedef struct packed {
    be_entry_kind_e kind;
    channel_t       chan;
    generation_t    gen;
  } queue_word_t;

  typedef struct packed {
    block_t        block;
    offset_t       offset;
    period_count_t period;
  } dump_tag_t;

  typedef struct packed {
    dump_tag_t tag;
    acc_t      acc;
  } dump_word_t;

  localparam int unsigned DumpWordW = $bits(dump_word_t);

  // channel settings kept in flops
  typedef struct packed {
    logic        active;
    generation_t gen;
    chan_mode_e  mode;
    logic        hold;
    logic [1:0]  coef_set;
    int_len_t    int_len;
    logic        aid_want;
    logic        aid_on;
    logic        cl_first;
  } chan_cfg_t;

  // report fields per channel
  typedef struct packed {
    iq_t             prompt;
    lock_flags_t     flags;
    logic [Cn0W-1:0] cn0;
    ho_report_t      handover;
  } report_t;

  // register map
  localparam logic [RegAddrW-1:0] CoefBase = 16'h0800;
  localparam logic [RegAddrW-1:0] L2IfRateAddr = 16'h0900;
  localparam logic [RegAddrW-1:0] LockBase = 16'h0A00;

  // dumps between dispatch and completion
  localparam int unsigned RobDepth = 12;
  localparam int unsigned RobPtrW = $clog2(RobDepth);
  localparam int unsigned RobCountW = $clog2(RobDepth + 1);

  // loop results and handover changes waiting for their updates
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned HoDepth = ResultDepth + 1;

  // fifo places at the lock part's inputs
  localparam int unsigned LockCredits = 2;
  localparam int unsigned LockCreditW = $clog2(LockCredits + 1);
  localparam int unsigned HoCredits = 2;
  localparam int unsigned HoCreditW = $clog2(HoCredits + 1);

  // crossings of the lock part
  typedef struct packed {
    logic     clear_valid;
    install_t clear;
    logic     dump_valid;
    lock_in_t dump;
    logic     ho_valid;
    ho_in_t   ho;
    reg_req_t req;
  } to_lock_t;

  typedef struct packed {
    logic      dump_credit;
    logic      lock_valid;
    lock_out_t lock;
    logic      ho_credit;
    logic      ho_valid;
    ho_out_t   ho;
    reg_rsp_t  rsp;
  } from_lock_t;

  // crossings of the discriminator part
  typedef struct packed {
    logic     costas;
    iq_t      prompt;
    iq_t      early;
    iq_t      late;
    logic     prev_valid;
    iq_t      prev;
    channel_t chan;
  } disc_in_t;

  typedef struct packed {
    disc_t    phase_err;
    disc_t    code_err;
    disc_t    freq_err;
    channel_t chan;
  } disc_out_t;

  typedef struct packed {
    logic     valid;
    disc_in_t entry;
  } to_disc_t;

  typedef struct packed {
    logic      valid;
    disc_out_t result;
  } from_disc_t;

  typedef struct packed {
    be_entry_kind_e kind;
    channel_t       chan;
    generation_t    gen;
    logic           stale;
  } rob_entry_t;

  typedef struct packed {
    channel_t                chan;
    generation_t             gen;
    chan_mode_e              mode;
    logic                    l2;
    logic                    hold;
    logic [1:0]              coef_set;
    int_len_t                length;
    dump_tag_t               tag;
    iq_t                     prompt;
    iq_t [NumSearchArms-1:0] cl_arms;
    logic                    cl_first;
    logic                    ho_mode_valid;
    chan_mode_e              ho_mode;
    ho_report_t              handover;
    loop_state_t             state;
    disc_t                   phase_err;
    disc_t                   code_err;
    disc_t                   freq_err;
    lock_out_t               lock;
  } dump_ctx_t;

  typedef struct packed {
    channel_t           chan;
    accel_t             accel;
    wide_t              freq;
    wide_t              code;
    carr_rate_t         carr_rate;
    logic signed [31:0] code_part;
    logic signed [33:0] doppler;
  } loop_result_t;

  // control-context operations
  typedef enum logic [2:0] {
    OpDump     = 3'd0,
    OpAidTerms = 3'd1,
    OpAidSet   = 3'd2,
    OpAidOff   = 3'd3
  } ctl_op_e;

  localparam int unsigned DopplerW = 34;

  typedef logic signed [DopplerW-1:0] doppler_t;

  typedef struct packed {
    ctl_op_e            kind;
    channel_t           chan;
    generation_t        gen;
    block_tag_t         eff;
    logic               l2;
    logic               set_carr;
    carr_rate_t         carr_rate;
    logic signed [31:0] code_part;
    doppler_t           doppler;
    logic               step_valid;
    period_count_t      period_adj;
    int_len_t           int_len;
    logic               aid_en;
    carr_rate_t         aid_q;
    aid_rem_t           aid_r;
    wide_t              freq;
    ho_out_t            ho;
  } ctl_op_t;

  typedef struct packed {
    wide_t      freq;
    carr_rate_t carr_rate;
  } ctl_fold_t;

  // crossings of the arithmetic part
  localparam int unsigned FilterCredits = 1;
  localparam int unsigned FilterCreditW = $clog2(FilterCredits + 1);
  localparam int unsigned OpCredits = 3;
  localparam int unsigned OpCreditW = $clog2(OpCredits + 1);

  typedef struct packed {
    channel_t            chan;
    logic [CoefSetW-1:0] set_index;
    int_len_t            length;
    disc_t               phase_err;
    disc_t               code_err;
    disc_t               freq_err;
    accel_t              accel;
    wide_t               freq;
    wide_t               code;
    carr_rate_t          if_rate;
  } filter_in_t;

  typedef struct packed {
    logic                valid;
    logic [CoefSetW-1:0] set_index;
    coef_set_t           value;
  } coef_write_t;

  typedef struct packed {
    logic               valid;
    logic               install;
    logic signed [32:0] doppler;
  } split_in_t;

  typedef struct packed {
    logic               valid;
    logic               install;
    logic signed [32:0] quot;
    aid_rem_t           rem;
  } split_out_t;

  typedef struct packed {
    logic     fold_valid;
    aid_rem_t rem;
    logic     init_valid;
    doppler_t doppler;
    logic     l2;
  } inst_mul_in_t;

  typedef struct packed {
    logic        fold_valid;
    logic [15:0] frac;
    logic        init_valid;
    mul_p_t      product;
  } inst_mul_out_t;

  typedef struct packed {
    logic    valid;
    ctl_op_t op;
  } op_in_t;

  typedef struct packed {
    logic      done;
    channel_t  chan;
    ctl_fold_t fold;
  } op_out_t;

  typedef struct packed {
    logic         rephase;
    coef_write_t  coef;
    logic         filter_valid;
    filter_in_t   filter;
    op_in_t       op;
    split_in_t    split;
    inst_mul_in_t inst;
  } to_arith_t;

  typedef struct packed {
    logic          filter_credit;
    logic          result_valid;
    loop_result_t  result;
    op_out_t       op;
    split_out_t    split;
    inst_mul_out_t inst;
  } from_arith_t;

endpackage
