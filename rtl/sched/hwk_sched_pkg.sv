package hwk_sched_pkg;

  import hwk_pkg::*;

  localparam int unsigned CtxWordW = 256;
  localparam int unsigned CtlWords = CtlCtxW / CtxWordW;
  localparam int unsigned DynWords = DynCtxW / CtxWordW;
  localparam int unsigned CtlAddrW = $clog2(NumChannels * CtlWords);
  localparam int unsigned DynAddrW = $clog2(NumChannels * DynWords);
  localparam int unsigned CountW = 3;
  localparam int unsigned RingLimit = RingMarginBlocks + 1;

  typedef logic [CtxWordW-1:0] ctx_word_t;
  typedef logic signed [CountW-1:0] inflight_t;

  // committed configuration, one entry per channel in the config store
  typedef struct packed {
    chan_mode_e    mode;
    logic [5:0]    prn;
    int_len_t      int_len;
    logic [1:0]    coef_set;
    logic          aid_en;
    logic          hold;
    spacing_t      early_spacing;
    spacing_t      very_early_spacing;
    carr_rate_t    carr_rate;
    phase_frac_t   carr_frac;
    cycle_count_t  carr_int;
    code_rate_t    code_rate;
    phase_frac_t   code_frac;
    chip_count_t   code_chip;
    period_count_t code_period;
    lfsr_state_t   code_a;
    lfsr_state_t   code_b;
    lfsr_state_t   cm_reset;
    lfsr_state_t   cl_reset;
  } stage_cfg_t;

  localparam int unsigned StageCfgW = $bits(stage_cfg_t);

  function automatic logic is_l1(channel_t chan);
    return 32'(chan) < NumL1Channels;
  endfunction

  function automatic channel_t lowest_channel(channel_mask_t mask);
    channel_t chan;
    chan = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (mask[c]) begin
        chan = channel_t'(c);
      end
    end
    return chan;
  endfunction

endpackage
