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

  function automatic logic is_l1(channel_t chan);
    return 32'(chan) < NumL1Channels;
  endfunction

  // install images
  // aiding applies to l2 channels only, so the enable is cleared on an l1 install
  function automatic ctl_ctx_t install_ctl(stage_cfg_t cfg, generation_t gen, channel_t chan);
    ctl_ctx_t ctl;
    ctl = '0;
    ctl.hold = cfg.hold;
    ctl.gen = gen;
    ctl.mode = cfg.mode;
    ctl.prn = cfg.prn;
    ctl.coef_set = cfg.coef_set;
    ctl.early_spacing = cfg.early_spacing;
    ctl.very_early_spacing = cfg.very_early_spacing;
    ctl.cur.carr_rate = cfg.carr_rate;
    ctl.cur.code_rate = cfg.code_rate;
    ctl.cur.aid_en = cfg.aid_en && !is_l1(chan);
    ctl.cur.int_len = cfg.int_len;
    ctl.cm_reset = cfg.cm_reset;
    ctl.cl_reset = cfg.cl_reset;
    return ctl;
  endfunction

  function automatic dyn_ctx_t install_dyn(stage_cfg_t cfg);
    staged_code_t code;
    dyn_ctx_t dyn;
    code.state_a = cfg.code_a;
    code.state_b = cfg.code_b;
    dyn = '0;
    dyn.fresh = 1'b1;
    dyn.nco.carr_int = cfg.carr_int;
    dyn.nco.carr_frac = cfg.carr_frac;
    dyn.nco.code_period = cfg.code_period;
    dyn.nco.code_chip = cfg.code_chip;
    dyn.nco.code_frac = cfg.code_frac;
    dyn.code_gen = CodeGenW'(code);
    return dyn;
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
