`include "hwk_assert.svh"

module hwk_be_top
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_lock_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  carr_rate_t                l1_if_rate_i,
    input  lfsr_state_t   [LfsrW-1:0] jump_row_i,
    input  logic                      be_valid_i,
    output logic                      be_ready_o,
    input  be_entry_t                 be_entry_i,
    input  acc_t                      be_acc_i,
    output logic                      ctl_rd_valid_o,
    input  logic                      ctl_rd_ready_i,
    output channel_t                  ctl_rd_chan_o,
    input  logic                      ctl_rd_rsp_valid_i,
    input  ctl_ctx_t                  ctl_rd_rsp_i,
    output logic                      ctl_wr_valid_o,
    input  logic                      ctl_wr_ready_i,
    output ctl_write_t                ctl_wr_o,
    output logic                      release_valid_o,
    output channel_t                  release_chan_o,
    output logic                      be_idle_o,
    input  logic                      install_valid_i,
    output logic                      install_ready_o,
    input  install_t                  install_i,
    output logic                      fields_valid_o,
    output epoch_fields_t             fields_o,
    output logic                      marker_valid_o,
    output block_t                    marker_block_o,
    output logic                      irq_slip_o,
    input  reg_req_t                  reg_req_i,
    output reg_rsp_t                  reg_rsp_o
);

  localparam int unsigned RobCountW = $clog2(RobDepth + 1);
  localparam int unsigned DiscResultW = 3 * DiscW;
  localparam int unsigned DiscFifoW = DiscResultW + ChannelW;

  // the l1 if rate comes from another unit's register and is held here for a cycle, which is
  // harmless for a value that the host changes only while the channels that use it are idle
  carr_rate_t l1_if_rate_q;

  always_ff @(posedge clk_i) begin
    l1_if_rate_q <= l1_if_rate_i;
  end

  // register block
  reg_req_t lock_req;
  reg_rsp_t lock_rsp;
  coef_set_t [NumCoefSets-1:0] coef;
  carr_rate_t l2_if_rate;

  hwk_be_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .lock_req_o  (lock_req),
      .lock_rsp_i  (lock_rsp),
      .coef_o      (coef),
      .l2_if_rate_o(l2_if_rate)
  );

  // entry queue, dump buffer and dispatch
  logic dispatch;
  logic dispatch_allow;
  logic dispatch_dump;
  channel_t dispatch_chan;
  logic entry_valid_q;
  queue_word_t entry_q;
  dump_tag_t entry_tag;
  acc_t dump_ram_rdata;
  block_t marker_fifo_block;
  logic queue_busy;
  logic rob_marker;

  hwk_be_queue u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .be_valid_i      (be_valid_i),
      .be_ready_o      (be_ready_o),
      .be_entry_i      (be_entry_i),
      .be_acc_i        (be_acc_i),
      .dispatch_allow_i(dispatch_allow),
      .dispatch_o      (dispatch),
      .dispatch_dump_o (dispatch_dump),
      .dispatch_chan_o (dispatch_chan),
      .entry_valid_o   (entry_valid_q),
      .entry_o         (entry_q),
      .entry_tag_o     (entry_tag),
      .entry_acc_o     (dump_ram_rdata),
      .marker_pop_i    (rob_marker),
      .marker_block_o  (marker_fifo_block),
      .busy_o          (queue_busy)
  );

  // loop state, written by completions and installs, read at dispatch
  logic state_en;
  logic state_we;
  channel_t state_addr;
  loop_state_t state_wdata;
  loop_state_t state_rdata;
  logic done_state_we;
  channel_t done_state_addr;
  loop_state_t done_state_wdata;
  logic inst_state_en;
  logic inst_state_we;
  channel_t inst_state_addr;
  loop_state_t inst_state_wdata;

  hwk_ram_sp #(
      .Depth(NumChannels),
      .Width(LoopStateW)
  ) u_loop_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (state_en),
      .we_i   (state_we),
      .addr_i (state_addr),
      .wdata_i(state_wdata),
      .rdata_o(state_rdata)
  );

  always_comb begin
    if (inst_state_en) begin
      state_en = 1'b1;
      state_we = inst_state_we;
      state_addr = inst_state_addr;
      state_wdata = inst_state_wdata;
    end else if (done_state_we) begin
      state_en = 1'b1;
      state_we = 1'b1;
      state_addr = done_state_addr;
      state_wdata = done_state_wdata;
    end else begin
      state_en = dispatch && dispatch_dump;
      state_we = 1'b0;
      state_addr = dispatch_chan;
      state_wdata = '0;
    end
  end

  // dispatch, one entry per slot
  logic [RobCountW-1:0] rob_count;
  logic rob_in_ready;
  logic install_busy;
  logic install_take;

  assign dispatch_allow = !done_state_we && !install_busy
      && (32'(rob_count) + 32'(entry_valid_q) < RobDepth);

  // entry context, one cycle after dispatch
  chan_cfg_t entry_cfg;
  logic entry_stale;
  logic entry_dump;
  logic entry_l2;
  dump_ctx_t entry_ctx;
  rob_entry_t rob_in;

  assign entry_stale = !entry_cfg.active || (entry_cfg.gen != entry_q.gen);
  assign entry_dump = entry_valid_q && (entry_q.kind == EntryDump) && !entry_stale;
  assign entry_l2 = (32'(entry_q.chan) >= NumL1Channels);
  assign rob_in = '{
          kind: entry_q.kind,
          chan: entry_q.chan,
          gen: entry_q.gen,
          stale: entry_stale
      };

  always_comb begin
    entry_ctx = '0;
    entry_ctx.chan = entry_q.chan;
    entry_ctx.gen = entry_q.gen;
    entry_ctx.mode = entry_cfg.mode;
    entry_ctx.l2 = entry_l2;
    entry_ctx.hold = entry_cfg.hold;
    entry_ctx.coef_set = entry_cfg.coef_set;
    entry_ctx.length = entry_l2 ? int_len_t'(L2DumpMs) : entry_cfg.int_len;
    entry_ctx.tag = entry_tag;
    entry_ctx.prompt = (entry_cfg.mode == ModeCl) ?
        dump_ram_rdata[ArmPrompt][SlotCl] : dump_ram_rdata[ArmPrompt][SlotCm];
    entry_ctx.cl_arms = {
      dump_ram_rdata[ArmVeryLate][SlotCl],
      dump_ram_rdata[ArmLate][SlotCl],
      dump_ram_rdata[ArmEarly][SlotCl],
      dump_ram_rdata[ArmVeryEarly][SlotCl]
    };
    entry_ctx.cl_first = entry_cfg.cl_first;
    entry_ctx.state = state_rdata;
  end

  // entries in flight, in queue order
  logic rob_valid;
  logic rob_pop;
  rob_entry_t rob_head;

  hwk_fifo_sync #(
      .Width($bits(rob_entry_t)),
      .Depth(RobDepth)
  ) u_rob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (entry_valid_q),
      .in_ready_o (rob_in_ready),
      .in_data_i  (rob_in),
      .out_valid_o(rob_valid),
      .out_ready_i(rob_pop),
      .out_data_o (rob_head),
      .count_o    (rob_count)
  );

  // dump contexts, with one pointer per step
  logic lock_send;
  logic filter_issue;
  logic issue_pop;
  logic done_pop;
  lock_out_t lock_head;
  ho_out_t ho_head;
  logic [DiscResultW-1:0] disc_head;
  logic [RobCountW-1:0] disc_count;
  logic [RobCountW-1:0] lock_count;
  logic [RobCountW-1:0] result_count;
  channel_t disc_head_chan;
  dump_ctx_t lock_ctx;
  dump_ctx_t filter_ctx;
  dump_ctx_t issue_ctx;
  dump_ctx_t done_ctx;

  hwk_be_ctx_buf u_ctx_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_dump_i   (entry_dump),
      .entry_ctx_i    (entry_ctx),
      .lock_send_i    (lock_send),
      .disc_i         (disc_head),
      .filter_issue_i (filter_issue),
      .lock_i         (lock_head),
      .issue_pop_i    (issue_pop),
      .ho_mode_valid_i(ho_head.mode_valid),
      .ho_mode_i      (ho_head.mode),
      .ho_report_i    (ho_report_t'(ho_head.status)),
      .done_pop_i     (done_pop),
      .lock_ctx_o     (lock_ctx),
      .filter_ctx_o   (filter_ctx),
      .issue_ctx_o    (issue_ctx),
      .done_ctx_o     (done_ctx)
  );

  // discriminators
  logic disc_valid;
  disc_t disc_phase;
  disc_t disc_code;
  disc_t disc_freq;
  channel_t disc_chan;
  logic disc_fifo_ready;
  logic disc_fifo_valid;

  hwk_disc_top #(
      .TagW(ChannelW)
  ) u_disc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(entry_dump),
      .costas_i(entry_cfg.mode != ModeCl),
      .prompt_i(entry_ctx.prompt),
      .early_i     ((entry_cfg.mode == ModeCl) ?
        dump_ram_rdata[ArmEarly][SlotCl] : dump_ram_rdata[ArmEarly][SlotCm]),
      .late_i      ((entry_cfg.mode == ModeCl) ?
        dump_ram_rdata[ArmLate][SlotCl] : dump_ram_rdata[ArmLate][SlotCm]),
      .prev_valid_i(state_rdata.prev_valid),
      .prev_i(state_rdata.prev),
      .tag_i(entry_q.chan),
      .valid_o(disc_valid),
      .phase_err_o(disc_phase),
      .code_err_o(disc_code),
      .freq_err_o(disc_freq),
      .tag_o(disc_chan)
  );

  hwk_fifo_sync #(
      .Width(DiscFifoW),
      .Depth(RobDepth)
  ) u_disc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (disc_valid),
      .in_ready_o (disc_fifo_ready),
      .in_data_i  ({disc_phase, disc_code, disc_freq, disc_chan}),
      .out_valid_o(disc_fifo_valid),
      .out_ready_i(lock_send),
      .out_data_o ({disc_head, disc_head_chan}),
      .count_o    (disc_count)
  );

  // lock unit
  lock_in_t lock_in;
  logic lock_in_ready;
  logic lock_out_valid;
  lock_out_t lock_out;
  logic lock_fifo_ready;
  logic lock_fifo_valid;
  channel_t install_chan;

  assign lock_send = disc_fifo_valid && lock_in_ready;

  always_comb begin
    lock_in = '0;
    lock_in.chan = lock_ctx.chan;
    lock_in.mode = lock_ctx.mode;
    lock_in.block = lock_ctx.tag.block;
    lock_in.offset = lock_ctx.tag.offset;
    lock_in.period = lock_ctx.tag.period;
    lock_in.prompt = lock_ctx.prompt;
    lock_in.phase_err = $signed(disc_head[3*DiscW-1:2*DiscW]);
    lock_in.code_err = $signed(disc_head[2*DiscW-1:DiscW]);
  end

  logic ho_in_ready;
  ho_in_t ho_in;
  logic ho_out_valid;
  ho_out_t ho_out;

  hwk_lock_top u_lock (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_valid_i   (install_take),
      .clear_chan_i    (install_chan),
      .clear_mode_i    (install_i.ctl.mode),
      .clear_hold_i    (install_i.ctl.hold),
      .clear_cl_reset_i(install_i.ctl.cl_reset),
      .jump_row_i      (jump_row_i),
      .in_valid_i      (disc_fifo_valid),
      .in_ready_o      (lock_in_ready),
      .in_i            (lock_in),
      .out_valid_o     (lock_out_valid),
      .out_o           (lock_out),
      .ho_valid_i      (filter_issue),
      .ho_ready_o      (ho_in_ready),
      .ho_i            (ho_in),
      .ho_valid_o      (ho_out_valid),
      .ho_o            (ho_out),
      .reg_req_i       (lock_req),
      .reg_rsp_o       (lock_rsp)
  );

  hwk_fifo_sync #(
      .Width($bits(lock_out_t)),
      .Depth(RobDepth)
  ) u_lock_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lock_out_valid),
      .in_ready_o (lock_fifo_ready),
      .in_data_i  (lock_out),
      .out_valid_o(lock_fifo_valid),
      .out_ready_i(filter_issue),
      .out_data_o (lock_head),
      .count_o    (lock_count)
  );

  // loop filters
  logic [CoefSetW-1:0] set_index;
  logic filter_valid;
  loop_result_t filter_result;
  logic result_fifo_ready;
  logic result_fifo_valid;
  loop_result_t result_head;
  logic code_held;

  assign filter_issue = lock_fifo_valid && ho_in_ready;
  assign set_index = {filter_ctx.coef_set, lock_head.flags.state == LockPll};
  assign code_held = (filter_ctx.mode == ModeClSearch) || (filter_ctx.mode == ModeClVerify);

  // the first cl dump after a takeover hides the half cycle that its own step removes
  logic  half_cycle;
  disc_t filter_phase_err;

  assign half_cycle = filter_ctx.cl_first && filter_ctx.prompt.i[AccW-1];
  assign filter_phase_err = half_cycle ? filter_ctx.phase_err + disc_t'(16'h8000) :
      filter_ctx.phase_err;

  always_comb begin
    ho_in = '0;
    ho_in.chan = filter_ctx.chan;
    ho_in.mode = filter_ctx.mode;
    ho_in.period = filter_ctx.tag.period;
    ho_in.code_lock = lock_head.flags.code_lock;
    ho_in.state = lock_head.flags.state;
    ho_in.prompt = filter_ctx.prompt;
    ho_in.arms = filter_ctx.cl_arms;
  end

  hwk_loop_filter u_filter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (filter_issue),
      .coef_i     (coef[set_index]),
      .length_i   (filter_ctx.length),
      .phase_err_i(filter_phase_err),
      .code_err_i (code_held ? disc_t'(0) : filter_ctx.code_err),
      .freq_err_i (filter_ctx.cl_first ? disc_t'(0) : filter_ctx.freq_err),
      .accel_i    (filter_ctx.state.accel),
      .freq_i     (filter_ctx.state.freq),
      .code_i     (filter_ctx.state.code),
      .if_rate_i  (filter_ctx.l2 ? l2_if_rate : l1_if_rate_q),
      .valid_o    (filter_valid),
      .accel_o    (filter_result.accel),
      .freq_o     (filter_result.freq),
      .code_o     (filter_result.code),
      .carr_rate_o(filter_result.carr_rate),
      .code_part_o(filter_result.code_part),
      .doppler_o  (filter_result.doppler)
  );

  hwk_fifo_sync #(
      .Width($bits(loop_result_t)),
      .Depth(RobDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (filter_valid),
      .in_ready_o (result_fifo_ready),
      .in_data_i  (filter_result),
      .out_valid_o(result_fifo_valid),
      .out_ready_i(issue_pop),
      .out_data_o (result_head),
      .count_o    (result_count)
  );

  // handover changes, one per dump in queue order
  logic ho_fifo_ready;
  logic ho_fifo_valid;
  logic [RobCountW-1:0] ho_count;

  hwk_fifo_sync #(
      .Width($bits(ho_out_t)),
      .Depth(RobDepth)
  ) u_ho_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ho_out_valid),
      .in_ready_o (ho_fifo_ready),
      .in_data_i  (ho_out),
      .out_valid_o(ho_fifo_valid),
      .out_ready_i(issue_pop),
      .out_data_o (ho_head),
      .count_o    (ho_count)
  );

  // control-context engine, shared by completions and installs
  logic op_valid;
  logic op_ready;
  ctl_op_t op;
  logic op_done;
  ctl_fold_t op_fold;
  logic done_op_valid;
  ctl_op_t done_op;
  logic inst_op_valid;
  ctl_op_t inst_op;

  assign op_valid = done_op_valid || inst_op_valid;
  assign op = inst_op_valid ? inst_op : done_op;

  hwk_be_ctl u_ctl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .op_valid_i        (op_valid),
      .op_ready_o        (op_ready),
      .op_i              (op),
      .done_o            (op_done),
      .fold_o            (op_fold),
      .ctl_rd_valid_o    (ctl_rd_valid_o),
      .ctl_rd_ready_i    (ctl_rd_ready_i),
      .ctl_rd_chan_o     (ctl_rd_chan_o),
      .ctl_rd_rsp_valid_i(ctl_rd_rsp_valid_i),
      .ctl_rd_rsp_i      (ctl_rd_rsp_i),
      .ctl_wr_valid_o    (ctl_wr_valid_o),
      .ctl_wr_ready_i    (ctl_wr_ready_i),
      .ctl_wr_o          (ctl_wr_o)
  );

  // aiding split, shared by completions and installs
  logic split_valid;
  logic signed [32:0] split_doppler;
  logic done_split_valid;
  logic inst_split_valid;
  logic signed [32:0] inst_split_doppler;
  logic split_out_valid;
  logic signed [32:0] split_quot;
  aid_rem_t split_rem;
  logic split_for_install;

  assign split_valid   = done_split_valid || inst_split_valid;
  assign split_doppler = inst_split_valid ? inst_split_doppler : 33'(result_head.doppler);

  hwk_loop_aid_split #(
      .TagW(1)
  ) u_split (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (split_valid),
      .doppler_i(split_doppler),
      .tag_i    (inst_split_valid),
      .valid_o  (split_out_valid),
      .quot_o   (split_quot),
      .rem_o    (split_rem),
      .tag_o    (split_for_install)
  );

  // completion, strictly in queue order
  logic rob_token;
  logic release_now;
  logic done_idle;
  channel_t partner;
  chan_cfg_t partner_cfg;


  hwk_be_done u_done (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rob_valid_i      (rob_valid),
      .rob_head_i       (rob_head),
      .rob_pop_o        (rob_pop),
      .token_o          (rob_token),
      .marker_o         (rob_marker),
      .release_o        (release_now),
      .issue_ctx_i      (issue_ctx),
      .result_valid_i   (result_fifo_valid && ho_fifo_valid),
      .result_i         (result_head),
      .ho_i             (ho_head),
      .issue_pop_o      (issue_pop),
      .retire_ctx_i     (done_ctx),
      .pop_o            (done_pop),
      .partner_o        (partner),
      .partner_cfg_i    (partner_cfg),
      .inst_op_valid_i  (inst_op_valid),
      .op_valid_o       (done_op_valid),
      .op_ready_i       (op_ready),
      .op_o             (done_op),
      .op_done_i        (op_done),
      .split_valid_o    (done_split_valid),
      .split_out_valid_i(split_out_valid),
      .split_quot_i     (split_quot),
      .split_rem_i      (split_rem),
      .state_we_o       (done_state_we),
      .state_addr_o     (done_state_addr),
      .state_wdata_o    (done_state_wdata),
      .idle_o           (done_idle)
  );

  // install
  logic install_done;
  logic aid_on_valid;
  channel_t aid_on_chan;
  logic aid_on_value;
  logic idle;
  chan_cfg_t [NumChannels-1:0] cfg;

  hwk_be_install u_install (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .install_take_i   (install_take),
      .install_i        (install_i),
      .l1_if_rate_i     (l1_if_rate_q),
      .l2_if_rate_i     (l2_if_rate),
      .cfg_i            (cfg),
      .busy_o           (install_busy),
      .done_o           (install_done),
      .state_en_o       (inst_state_en),
      .state_we_o       (inst_state_we),
      .state_addr_o     (inst_state_addr),
      .state_wdata_o    (inst_state_wdata),
      .state_rdata_i    (state_rdata),
      .split_valid_o    (inst_split_valid),
      .split_doppler_o  (inst_split_doppler),
      .split_out_valid_i(split_out_valid),
      .split_quot_i     (split_quot),
      .split_rem_i      (split_rem),
      .op_valid_o       (inst_op_valid),
      .op_ready_i       (op_ready),
      .op_o             (inst_op),
      .op_done_i        (op_done),
      .op_fold_i        (op_fold),
      .aid_on_valid_o   (aid_on_valid),
      .aid_on_chan_o    (aid_on_chan),
      .aid_on_o         (aid_on_value)
  );

  assign idle = !queue_busy && !rob_valid && !install_busy && op_ready;
  assign install_ready_o = idle;
  assign install_take = install_valid_i && install_ready_o;
  assign install_chan = install_i.chan;

  // channel settings and report fields

  hwk_be_chan u_chan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .install_take_i (install_take),
      .install_i      (install_i),
      .aid_on_valid_i (aid_on_valid),
      .aid_on_chan_i  (aid_on_chan),
      .aid_on_i       (aid_on_value),
      .done_pop_i     (done_pop),
      .done_ctx_i     (done_ctx),
      .token_i        (rob_token),
      .token_entry_i  (rob_head),
      .dispatch_i     (dispatch),
      .dispatch_chan_i(dispatch_chan),
      .entry_cfg_o    (entry_cfg),
      .partner_chan_i (partner),
      .partner_cfg_o  (partner_cfg),
      .fields_valid_o (fields_valid_o),
      .fields_o       (fields_o),
      .irq_slip_o     (irq_slip_o),
      .cfg_o          (cfg)
  );

  // outputs
  // markers leave through flops to stay behind the fields of earlier tokens, which are
  // registered in hwk_be_chan
  logic   marker_valid_q;
  block_t marker_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_valid_q <= 1'b0;
    end else begin
      marker_valid_q <= rob_marker;
    end
  end

  always_ff @(posedge clk_i) begin
    marker_block_q <= marker_fifo_block;
  end

  assign marker_valid_o = marker_valid_q;
  assign marker_block_o = marker_block_q;
  assign release_valid_o = release_now;
  assign release_chan_o = rob_head.chan;
  assign be_idle_o = idle;

  `HWK_ASSERT(results_bounded_a,
              32'(disc_count) + 32'(lock_count) + 32'(result_count) <= 32'(rob_count), clk_i,
              rst_ni)
  `HWK_ASSERT(split_owner_a, split_out_valid |-> (split_for_install == install_busy), clk_i, rst_ni)
  `HWK_ASSERT(rob_space_a, entry_valid_q |-> rob_in_ready, clk_i, rst_ni)
  `HWK_ASSERT(disc_space_a, disc_valid |-> disc_fifo_ready, clk_i, rst_ni)
  `HWK_ASSERT(lock_space_a, lock_out_valid |-> lock_fifo_ready, clk_i, rst_ni)
  `HWK_ASSERT(result_space_a, filter_valid |-> result_fifo_ready, clk_i, rst_ni)
  `HWK_ASSERT(ho_bounded_a, 32'(ho_count) <= 32'(rob_count), clk_i, rst_ni)
  `HWK_ASSERT(ho_space_a, ho_out_valid |-> ho_fifo_ready, clk_i, rst_ni)
  `HWK_ASSERT(ho_order_a, issue_pop |-> ho_fifo_valid && (ho_head.chan == issue_ctx.chan), clk_i,
              rst_ni)
  `HWK_ASSERT(disc_order_a, lock_send |-> (disc_head_chan == lock_ctx.chan), clk_i, rst_ni)
  `HWK_ASSERT(lock_order_a, filter_issue |-> (lock_head.chan == filter_ctx.chan), clk_i, rst_ni)
  `HWK_ASSERT(release_order_a, done_pop |-> (rob_head.chan == done_ctx.chan), clk_i, rst_ni)
  `HWK_ASSERT(install_when_idle_a, install_take |-> !be_valid_i, clk_i, rst_ni)
  `HWK_ASSERT(no_entry_while_install_a, install_busy |-> !rob_valid, clk_i, rst_ni)
  `HWK_ASSERT(install_done_idle_a, install_done |-> done_idle, clk_i, rst_ni)

endmodule
