`include "hwk_assert.svh"

module hwk_be_chan
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            install_take_i,
    input  install_t                        install_i,
    input  logic                            aid_on_valid_i,
    input  channel_t                        aid_on_chan_i,
    input  logic                            aid_on_i,
    input  logic                            done_pop_i,
    input  dump_ctx_t                       done_ctx_i,
    input  logic                            token_i,
    input  rob_entry_t                      token_entry_i,
    input  logic                            dispatch_i,
    input  channel_t                        dispatch_chan_i,
    output chan_cfg_t                       entry_cfg_o,
    input  channel_t                        partner_chan_i,
    output chan_cfg_t                       partner_cfg_o,
    output logic                            fields_valid_o,
    output epoch_fields_t                   fields_o,
    output logic                            irq_slip_o,
    output chan_cfg_t     [NumChannels-1:0] cfg_o
);

  chan_cfg_t [NumChannels-1:0] cfg_q;
  report_t   [NumChannels-1:0] report_q;
  report_t                     done_report;
  report_t                     token_report;
  logic                        slip_rise;

  // reads of the per-channel flops; channel numbers past 39 read as zero
  function automatic chan_cfg_t cfg_of(channel_t c);
    chan_cfg_t value;
    value = '0;
    for (int unsigned k = 0; k < NumChannels; k++) begin
      if (32'(c) == k) value = cfg_q[k];
    end
    return value;
  endfunction

  function automatic report_t report_of(channel_t c);
    report_t value;
    value = '0;
    for (int unsigned k = 0; k < NumChannels; k++) begin
      if (32'(c) == k) value = report_q[k];
    end
    return value;
  endfunction

  assign partner_cfg_o = cfg_of(partner_chan_i);
  assign token_report = report_of(token_entry_i.chan);
  assign done_report = report_of(done_ctx_i.chan);
  assign cfg_o = cfg_q;

  // the entry's settings are read at dispatch so the 40-way select has a stage of its own. No
  // setting can change in that cycle, because installs and retires hold dispatch.
  chan_cfg_t entry_cfg_q;

  always_ff @(posedge clk_i) begin
    if (dispatch_i) begin
      entry_cfg_q <= cfg_of(dispatch_chan_i);
    end
  end

  assign entry_cfg_o = entry_cfg_q;

  // channel settings
  logic install_aid_want;

  assign install_aid_want = install_i.ctl.cur.aid_en && (install_i.ctl.mode != ModeOff)
      && (32'(install_i.chan) >= NumL1Channels);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      if (install_take_i) begin
        cfg_q[install_i.chan] <= '{
            active: (install_i.ctl.mode != ModeOff),
            gen: install_i.gen,
            mode: install_i.ctl.mode,
            hold: install_i.ctl.hold,
            coef_set: install_i.ctl.coef_set,
            int_len: install_i.ctl.cur.int_len,
            aid_want: install_aid_want,
            aid_on: 1'b0,
            cl_first: 1'b0
        };
      end
      if (aid_on_valid_i) begin
        cfg_q[aid_on_chan_i].aid_on <= aid_on_i;
      end
      if (done_pop_i && !done_ctx_i.hold && done_ctx_i.lock.align_valid) begin
        cfg_q[done_ctx_i.chan].int_len <= done_ctx_i.lock.int_len;
      end
      if (done_pop_i && !done_ctx_i.hold) begin
        cfg_q[done_ctx_i.chan].cl_first <= done_ctx_i.ho_mode_valid
            && (done_ctx_i.ho_mode == ModeCl);
        if (done_ctx_i.ho_mode_valid) begin
          cfg_q[done_ctx_i.chan].mode <= done_ctx_i.ho_mode;
        end
      end
    end
  end

  // report fields and the sticky slip
  assign slip_rise = done_pop_i && done_ctx_i.lock.flags.slip && !done_report.flags.slip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q <= '0;
    end else begin
      if (install_take_i) begin
        report_q[install_i.chan] <= '0;
      end
      if (token_i) begin
        report_q[token_entry_i.chan].flags.slip <= 1'b0;
      end
      if (done_pop_i) begin
        report_q[done_ctx_i.chan].prompt <= done_ctx_i.prompt;
        report_q[done_ctx_i.chan].flags <= done_ctx_i.lock.flags;
        report_q[done_ctx_i.chan].flags.slip <= done_ctx_i.lock.flags.slip
            || done_report.flags.slip;
        report_q[done_ctx_i.chan].cn0 <= done_ctx_i.lock.cn0;
        report_q[done_ctx_i.chan].handover <= done_ctx_i.handover;
      end
    end
  end

  // epoch fields and the slip pulse, through flops because the report read is a 40-way select
  logic fields_valid_q;
  epoch_fields_t fields_q;
  logic slip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_valid_q <= 1'b0;
      slip_q <= 1'b0;
    end else begin
      fields_valid_q <= token_i && !token_entry_i.stale;
      slip_q <= slip_rise;
    end
  end

  always_ff @(posedge clk_i) begin
    fields_q <= '0;
    fields_q.chan <= token_entry_i.chan;
    fields_q.gen <= token_entry_i.gen;
    fields_q.prompt <= token_report.prompt;
    fields_q.lock <= token_report.flags;
    fields_q.cn0 <= token_report.cn0;
    fields_q.handover <= token_report.handover;
  end

  assign fields_valid_o = fields_valid_q;
  assign fields_o = fields_q;
  assign irq_slip_o = slip_q;

  `HWK_ASSERT(install_chan_legal_a, install_take_i |-> (32'(install_i.chan) < NumChannels), clk_i,
              rst_ni)

endmodule
