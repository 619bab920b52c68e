`include "hwk_assert.svh"

module hwk_be_chan
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          install_take_i,
    input  install_t      install_i,
    input  logic          aid_on_valid_i,
    input  channel_t      aid_on_chan_i,
    input  logic          aid_on_i,
    input  logic          done_pop_i,
    input  dump_ctx_t     done_ctx_i,
    input  logic          token_i,
    input  rob_entry_t    token_entry_i,
    input  logic          dispatch_i,
    input  channel_t      dispatch_chan_i,
    output chan_cfg_t     entry_cfg_o,
    input  channel_t      partner_chan_i,
    output chan_cfg_t     partner_cfg_o,
    output logic          fields_valid_o,
    output epoch_fields_t fields_o,
    output logic          irq_slip_o
);

  chan_cfg_t [NumChannels-1:0] cfg_q;

  // reads of the per-channel flops; channel numbers past 39 read as zero
  function automatic chan_cfg_t cfg_of(channel_t c);
    chan_cfg_t value;
    value = '0;
    for (int unsigned k = 0; k < NumChannels; k++) begin
      if (32'(c) == k) value = cfg_q[k];
    end
    return value;
  endfunction

  assign partner_cfg_o = cfg_of(partner_chan_i);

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

  // report fields
  // Every access comes from the head of the reorder buffer or from an install, so one port is
  // enough. A token reads the fields, which leave one cycle later with the ram output.
  logic report_en;
  logic report_we;
  channel_t report_addr;
  report_t report_wdata;
  report_t report_rdata;

  always_comb begin
    report_en = install_take_i || done_pop_i || token_i;
    report_we = install_take_i || done_pop_i;
    report_addr = token_entry_i.chan;
    report_wdata = '0;
    if (install_take_i) begin
      report_addr = install_i.chan;
    end else if (done_pop_i) begin
      report_addr = done_ctx_i.chan;
      report_wdata = '{
          prompt: done_ctx_i.prompt,
          flags: done_ctx_i.lock.flags,
          cn0: done_ctx_i.lock.cn0,
          handover: done_ctx_i.handover
      };
    end
  end

  hwk_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(report_t))
  ) u_report (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (report_en),
      .we_i   (report_we),
      .addr_i (report_addr),
      .wdata_i(report_wdata),
      .rdata_o(report_rdata)
  );

  // sticky slip, set by dumps and cleared by the token that reports it
  logic [NumChannels-1:0] slip_q;
  logic slip_rise;
  logic done_slip;
  logic token_slip;

  always_comb begin
    done_slip  = 1'b0;
    token_slip = 1'b0;
    for (int unsigned k = 0; k < NumChannels; k++) begin
      if (32'(done_ctx_i.chan) == k) done_slip = slip_q[k];
      if (32'(token_entry_i.chan) == k) token_slip = slip_q[k];
    end
  end

  assign slip_rise = done_pop_i && done_ctx_i.lock.flags.slip && !done_slip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slip_q <= '0;
    end else begin
      if (install_take_i) begin
        slip_q[install_i.chan] <= 1'b0;
      end
      if (token_i) begin
        slip_q[token_entry_i.chan] <= 1'b0;
      end
      if (done_pop_i && done_ctx_i.lock.flags.slip) begin
        slip_q[done_ctx_i.chan] <= 1'b1;
      end
    end
  end

  // epoch fields and the slip pulse
  logic fields_valid_q;
  logic slip_pulse_q;
  channel_t token_chan_q;
  generation_t token_gen_q;
  chan_mode_e token_mode_q;
  logic token_slip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_valid_q <= 1'b0;
      slip_pulse_q   <= 1'b0;
    end else begin
      fields_valid_q <= token_i && !token_entry_i.stale;
      slip_pulse_q   <= slip_rise;
    end
  end

  always_ff @(posedge clk_i) begin
    token_chan_q <= token_entry_i.chan;
    token_gen_q  <= token_entry_i.gen;
    token_mode_q <= cfg_of(token_entry_i.chan).mode;
    token_slip_q <= token_slip;
  end

  epoch_fields_t fields;

  always_comb begin
    fields = '0;
    fields.chan = token_chan_q;
    fields.gen = token_gen_q;
    fields.mode = token_mode_q;
    fields.prompt = report_rdata.prompt;
    fields.lock = report_rdata.flags;
    fields.lock.slip = token_slip_q;
    fields.cn0 = report_rdata.cn0;
    fields.handover = report_rdata.handover;
  end

  // the ram output is registered once more before it leaves
  logic fields_out_valid_q;
  epoch_fields_t fields_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fields_out_valid_q <= 1'b0;
    end else begin
      fields_out_valid_q <= fields_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fields_valid_q) begin
      fields_q <= fields;
    end
  end

  assign fields_valid_o = fields_out_valid_q;
  assign fields_o = fields_q;
  assign irq_slip_o = slip_pulse_q;

  `HWK_ASSERT(report_port_free_a, $onehot0({install_take_i, done_pop_i, token_i}), clk_i, rst_ni)
  `HWK_ASSERT(install_chan_legal_a, install_take_i |-> (32'(install_i.chan) < NumChannels), clk_i,
              rst_ni)

endmodule
