`include "hwk_assert.svh"

module hwk_be_top
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_lock_pkg::*;
  import hwk_be_pkg::*;
#(
    parameter int unsigned CrossStages = 0
) (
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
    output logic                      install_done_o,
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

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // the l1 if rate comes from another unit's register and is held here for a cycle, which is
  // harmless for a value that the host changes only while the channels that use it are idle
  carr_rate_t l1_if_rate_q;

  always_ff @(posedge clk_i) begin
    l1_if_rate_q <= l1_if_rate_i;
  end

  // register block
  reg_req_t lock_req;
  reg_rsp_t lock_rsp;
  coef_write_t coef_write;
  carr_rate_t l2_if_rate;

  hwk_be_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .lock_req_o  (lock_req),
      .lock_rsp_i  (lock_rsp),
      .coef_write_o(coef_write),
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
      .rst_ni          (rst_n),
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
  dump_ctx_t done_ctx;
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

  // The previous prompt and the loop integrators are kept apart, so that a held dump rewrites
  // only its previous prompt.
  typedef struct packed {
    logic prev_valid;
    iq_t  prev;
  } prev_state_t;

  typedef struct packed {
    accel_t     accel;
    wide_t      freq;
    wide_t      code;
    carr_rate_t rate;
  } kept_state_t;

  logic state_held;
  logic kept_we;
  prev_state_t prev_wdata;
  prev_state_t prev_rdata;
  kept_state_t kept_wdata;
  kept_state_t kept_rdata;

  assign prev_wdata = '{prev_valid: state_wdata.prev_valid, prev: state_wdata.prev};
  assign kept_wdata = '{
          accel: state_wdata.accel,
          freq: state_wdata.freq,
          code: state_wdata.code,
          rate: state_wdata.rate
      };
  assign kept_we = state_we && !state_held;

  always_comb begin
    state_rdata = '0;
    state_rdata.prev_valid = prev_rdata.prev_valid;
    state_rdata.prev = prev_rdata.prev;
    state_rdata.accel = kept_rdata.accel;
    state_rdata.freq = kept_rdata.freq;
    state_rdata.code = kept_rdata.code;
    state_rdata.rate = kept_rdata.rate;
  end

  hwk_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(prev_state_t))
  ) u_prev_state (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .en_i   (state_en),
      .we_i   (state_we),
      .addr_i (state_addr),
      .wdata_i(prev_wdata),
      .rdata_o(prev_rdata)
  );

  hwk_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(kept_state_t))
  ) u_loop_state (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .en_i   (state_en && (kept_we || !state_we)),
      .we_i   (kept_we),
      .addr_i (state_addr),
      .wdata_i(kept_wdata),
      .rdata_o(kept_rdata)
  );

  always_comb begin
    state_held = 1'b0;
    if (inst_state_en) begin
      state_en = 1'b1;
      state_we = inst_state_we;
      state_addr = inst_state_addr;
      state_wdata = inst_state_wdata;
    end else if (done_state_we) begin
      state_en = 1'b1;
      state_we = 1'b1;
      state_held = done_ctx.hold;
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
  logic idle_q;
  logic install_ready_q;
  logic install_owed_q;
  logic install_done_q;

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
      .rst_ni     (rst_n),
      .in_valid_i (entry_valid_q),
      .in_ready_o (rob_in_ready),
      .in_data_i  (rob_in),
      .out_valid_o(rob_valid),
      .out_ready_i(rob_pop),
      .out_data_o (rob_head),
      .count_o    (rob_count)
  );

  // issue slots
  // The arithmetic part restarts its slot frame when an entry is dispatched into an empty back
  // end, so that a burst meets its slots without waiting. Nothing uses the multipliers then.
  logic rephase;

  assign rephase = dispatch && !rob_valid && !entry_valid_q;

  // discriminator part
  // The entry leaves a register here and enters another in the part, so a dispatch into an
  // empty back end starts two slots earlier than it would with the discriminators in place.
  logic disc_send_valid_q;
  disc_in_t disc_send_q;
  disc_in_t disc_send;
  slot_e entry_slot;

  assign entry_slot = (entry_cfg.mode == ModeCl) ? SlotCl : SlotCm;
  assign disc_send = '{
          costas: entry_cfg.mode != ModeCl,
          prompt: entry_ctx.prompt,
          early: dump_ram_rdata[ArmEarly][entry_slot],
          late: dump_ram_rdata[ArmLate][entry_slot],
          prev_valid: entry_ctx.state.prev_valid,
          prev: entry_ctx.state.prev,
          chan: entry_ctx.chan
      };

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      disc_send_valid_q <= 1'b0;
    end else begin
      disc_send_valid_q <= entry_dump;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_dump) begin
      disc_send_q <= disc_send;
    end
  end

  to_disc_t   to_disc;
  to_disc_t   disc_part_in;
  from_disc_t disc_part_out;
  from_disc_t from_disc;

  assign to_disc = '{valid: disc_send_valid_q, entry: disc_send_q};

  hwk_be_cross #(
      .Width ($bits(to_disc_t)),
      .Stages(CrossStages)
  ) u_to_disc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(to_disc),
      .data_o(disc_part_in)
  );

  hwk_be_disc u_disc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (disc_part_in.valid),
      .in_i       (disc_part_in.entry),
      .out_valid_o(disc_part_out.valid),
      .out_o      (disc_part_out.result)
  );

  hwk_be_cross #(
      .Width ($bits(from_disc_t)),
      .Stages(CrossStages)
  ) u_from_disc (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(disc_part_out),
      .data_o(from_disc)
  );

  // dump path from the discriminators to the loop-filter results
  logic issue_pop;
  logic done_pop;
  logic result_valid;
  loop_result_t result_head;
  ho_out_t ho_head;
  dump_ctx_t issue_ctx;
  logic [RobCountW+1:0] track_count;
  logic [RobCountW-1:0] ho_count;

  logic lock_send_valid;
  lock_in_t lock_send_entry;
  logic lock_credit;
  logic lock_back_valid;
  lock_out_t lock_back;
  logic ho_send_valid;
  ho_in_t ho_send_entry;
  logic ho_credit;
  logic ho_back_valid;
  ho_out_t ho_back;
  logic filter_send_valid;
  filter_in_t filter_send;
  logic filter_credit;
  logic filter_back_valid;
  loop_result_t filter_back;

  hwk_be_track u_track (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .l1_if_rate_i(l1_if_rate_q),
      .l2_if_rate_i(l2_if_rate),
      .lock_valid_o(lock_send_valid),
      .lock_o(lock_send_entry),
      .lock_credit_i(lock_credit),
      .lock_valid_i(lock_back_valid),
      .lock_i(lock_back),
      .ho_in_valid_o(ho_send_valid),
      .ho_in_o(ho_send_entry),
      .ho_in_credit_i(ho_credit),
      .ho_out_valid_i(ho_back_valid),
      .ho_out_i(ho_back),
      .entry_dump_i(entry_dump),
      .entry_ctx_i(entry_ctx),
      .disc_valid_i(from_disc.valid),
      .disc_i(from_disc.result),
      .issue_pop_i(issue_pop),
      .done_pop_i(done_pop),
      .filter_valid_o(filter_send_valid),
      .filter_o(filter_send),
      .filter_credit_i(filter_credit),
      .filter_valid_i(filter_back_valid),
      .filter_i(filter_back),
      .result_valid_o(result_valid),
      .result_o(result_head),
      .ho_o(ho_head),
      .issue_ctx_o(issue_ctx),
      .done_ctx_o(done_ctx),
      .in_flight_o(track_count),
      .ho_count_o(ho_count)
  );

  // lock and handover part
  // Every crossing to and from the part can take extra register stages in a bench build. Each
  // one only delays its entries, because the part takes entries against credits and returns its
  // results in order.
  logic clear_valid_q;
  install_t clear_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid_q <= 1'b0;
    end else begin
      clear_valid_q <= install_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_take) begin
      clear_q <= install_i;
    end
  end

  to_lock_t   to_lock;
  to_lock_t   part_in;
  from_lock_t part_out;
  from_lock_t from_lock;

  assign to_lock = '{
          clear_valid: clear_valid_q,
          clear: clear_q,
          dump_valid: lock_send_valid,
          dump: lock_send_entry,
          ho_valid: ho_send_valid,
          ho: ho_send_entry,
          req: lock_req
      };

  hwk_be_cross #(
      .Width ($bits(to_lock_t)),
      .Stages(CrossStages)
  ) u_to_lock (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(to_lock),
      .data_o(part_in)
  );

  hwk_be_lock u_lock (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .jump_row_i   (jump_row_i),
      .clear_valid_i(part_in.clear_valid),
      .clear_i      (part_in.clear),
      .dump_valid_i (part_in.dump_valid),
      .dump_i       (part_in.dump),
      .dump_credit_o(part_out.dump_credit),
      .lock_valid_o (part_out.lock_valid),
      .lock_o       (part_out.lock),
      .ho_valid_i   (part_in.ho_valid),
      .ho_i         (part_in.ho),
      .ho_credit_o  (part_out.ho_credit),
      .ho_valid_o   (part_out.ho_valid),
      .ho_o         (part_out.ho),
      .reg_req_i    (part_in.req),
      .reg_rsp_o    (part_out.rsp)
  );

  hwk_be_cross #(
      .Width ($bits(from_lock_t)),
      .Stages(CrossStages)
  ) u_from_lock (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(part_out),
      .data_o(from_lock)
  );

  assign lock_credit = from_lock.dump_credit;
  assign lock_back_valid = from_lock.lock_valid;
  assign lock_back = from_lock.lock;
  assign ho_credit = from_lock.ho_credit;
  assign ho_back_valid = from_lock.ho_valid;
  assign ho_back = from_lock.ho;
  assign lock_rsp = from_lock.rsp;

  // arithmetic part
  // Every crossing to and from the part can take extra register stages in a bench build, which
  // only delay its entries, because the part keeps its own issue slots.
  logic op_room;
  logic op_idle;
  logic op_done;
  ctl_fold_t op_fold;
  logic done_op_valid;
  ctl_op_t done_op;
  logic inst_op_valid;
  ctl_op_t inst_op;
  logic done_split_valid;
  logic inst_split_valid;
  logic signed [32:0] inst_split_doppler;
  logic split_out_valid;
  logic signed [32:0] split_quot;
  aid_rem_t split_rem;
  logic split_for_install;
  inst_mul_in_t inst_mul;
  inst_mul_out_t inst_mul_back;
  to_arith_t to_arith;
  to_arith_t arith_in;
  from_arith_t arith_out;
  from_arith_t from_arith;

  hwk_be_arith_link u_arith_link (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .rephase_i           (rephase),
      .coef_write_i        (coef_write),
      .filter_valid_i      (filter_send_valid),
      .filter_i            (filter_send),
      .filter_credit_o     (filter_credit),
      .result_valid_o      (filter_back_valid),
      .result_o            (filter_back),
      .done_op_valid_i     (done_op_valid),
      .done_op_i           (done_op),
      .inst_op_valid_i     (inst_op_valid),
      .inst_op_i           (inst_op),
      .op_room_o           (op_room),
      .op_idle_o           (op_idle),
      .op_done_o           (op_done),
      .op_fold_o           (op_fold),
      .done_split_valid_i  (done_split_valid),
      .done_split_doppler_i(33'(result_head.doppler)),
      .inst_split_valid_i  (inst_split_valid),
      .inst_split_doppler_i(inst_split_doppler),
      .split_valid_o       (split_out_valid),
      .split_quot_o        (split_quot),
      .split_rem_o         (split_rem),
      .split_install_o     (split_for_install),
      .inst_mul_i          (inst_mul),
      .inst_mul_o          (inst_mul_back),
      .to_arith_o          (to_arith),
      .from_arith_i        (from_arith)
  );

  hwk_be_cross #(
      .Width ($bits(to_arith_t)),
      .Stages(CrossStages)
  ) u_to_arith (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(to_arith),
      .data_o(arith_in)
  );

  hwk_be_arith u_arith (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .in_i              (arith_in),
      .out_o             (arith_out),
      .ctl_rd_valid_o    (ctl_rd_valid_o),
      .ctl_rd_ready_i    (ctl_rd_ready_i),
      .ctl_rd_chan_o     (ctl_rd_chan_o),
      .ctl_rd_rsp_valid_i(ctl_rd_rsp_valid_i),
      .ctl_rd_rsp_i      (ctl_rd_rsp_i),
      .ctl_wr_valid_o    (ctl_wr_valid_o),
      .ctl_wr_ready_i    (ctl_wr_ready_i),
      .ctl_wr_o          (ctl_wr_o)
  );

  hwk_be_cross #(
      .Width ($bits(from_arith_t)),
      .Stages(CrossStages)
  ) u_from_arith (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(arith_out),
      .data_o(from_arith)
  );

  // completion, strictly in queue order
  logic rob_token;
  logic release_now;
  logic done_idle;
  channel_t partner;
  chan_cfg_t partner_cfg;


  hwk_be_done u_done (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .rob_valid_i      (rob_valid),
      .rob_head_i       (rob_head),
      .rob_pop_o        (rob_pop),
      .token_o          (rob_token),
      .marker_o         (rob_marker),
      .release_o        (release_now),
      .issue_ctx_i      (issue_ctx),
      .result_valid_i   (result_valid),
      .result_i         (result_head),
      .ho_i             (ho_head),
      .issue_pop_o      (issue_pop),
      .retire_ctx_i     (done_ctx),
      .pop_o            (done_pop),
      .partner_o        (partner),
      .partner_cfg_i    (partner_cfg),
      .inst_op_valid_i  (inst_op_valid),
      .op_valid_o       (done_op_valid),
      .op_ready_i       (op_room),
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
  channel_t inst_peer;

  hwk_be_install u_install (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .install_take_i   (install_take),
      .install_i        (install_i),
      .l1_if_rate_i     (l1_if_rate_q),
      .l2_if_rate_i     (l2_if_rate),
      .peer_chan_o      (inst_peer),
      .peer_cfg_i       (partner_cfg),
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
      .op_ready_i       (op_room),
      .op_o             (inst_op),
      .op_done_i        (op_done),
      .op_fold_i        (op_fold),
      .mul_o            (inst_mul),
      .mul_i            (inst_mul_back),
      .aid_on_valid_o   (aid_on_valid),
      .aid_on_chan_o    (aid_on_chan),
      .aid_on_o         (aid_on_value)
  );

  assign idle = !queue_busy && !rob_valid && !install_busy && op_idle;
  assign install_take = install_valid_i && idle_q;

  // idle flag, install ready and install done
  // The flag falls in the cycle after an entry arrives or an install is taken, so it never
  // shows idle for work that has already reached the port. The scheduler waits on the done pulse.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
      install_owed_q <= 1'b0;
      install_done_q <= 1'b0;
    end else begin
      idle_q <= idle && !be_valid_i && !install_take;
      install_done_q <= install_owed_q && idle;
      if (install_take) begin
        install_owed_q <= 1'b1;
      end else if (idle) begin
        install_owed_q <= 1'b0;
      end
    end
  end

  // The port has its own copy of the idle flag, so the flag's other loads stay off the port path.
  // The copy takes its own output where the flag takes the install take, which keeps synthesis
  // from merging the two flops, and both stay equal from reset on.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      install_ready_q <= 1'b0;
    end else begin
      install_ready_q <= idle && !be_valid_i && !(install_valid_i && install_ready_q);
    end
  end

  assign install_ready_o = install_ready_q;

  // channel settings and report fields

  hwk_be_chan u_chan (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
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
      .partner_chan_i (install_busy ? inst_peer : partner),
      .partner_cfg_o  (partner_cfg),
      .fields_valid_o (fields_valid_o),
      .fields_o       (fields_o),
      .irq_slip_o     (irq_slip_o)
  );

  // outputs
  // markers take two flops to stay behind the fields of earlier tokens, which leave hwk_be_chan
  // two cycles after their token
  logic     marker_pend_q;
  block_t   marker_pend_block_q;
  logic     marker_valid_q;
  block_t   marker_block_q;
  logic     release_valid_q;
  channel_t release_chan_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      marker_pend_q   <= 1'b0;
      marker_valid_q  <= 1'b0;
      release_valid_q <= 1'b0;
    end else begin
      marker_pend_q   <= rob_marker;
      marker_valid_q  <= marker_pend_q;
      release_valid_q <= release_now;
    end
  end

  always_ff @(posedge clk_i) begin
    marker_pend_block_q <= marker_fifo_block;
    marker_block_q <= marker_pend_block_q;
    release_chan_q <= rob_head.chan;
  end

  assign marker_valid_o = marker_valid_q;
  assign marker_block_o = marker_block_q;
  assign release_valid_o = release_valid_q;
  assign release_chan_o = release_chan_q;
  assign be_idle_o = idle_q;
  assign install_done_o = install_done_q;

  `HWK_ASSERT(results_bounded_a, 32'(track_count) <= 32'(rob_count), clk_i, rst_ni)
  `HWK_ASSERT(split_owner_a, split_out_valid |-> (split_for_install == install_busy), clk_i, rst_ni)
  `HWK_ASSERT(rob_space_a, entry_valid_q |-> rob_in_ready, clk_i, rst_ni)
  `HWK_ASSERT(ho_bounded_a, 32'(ho_count) <= 32'(rob_count), clk_i, rst_ni)
  `HWK_ASSERT(release_order_a, done_pop |-> (rob_head.chan == done_ctx.chan), clk_i, rst_ni)
  `HWK_ASSERT(install_when_idle_a, install_take |-> !be_valid_i, clk_i, rst_ni)
  `HWK_ASSERT(no_entry_while_install_a, install_busy |-> !rob_valid, clk_i, rst_ni)
  `HWK_ASSERT(install_done_idle_a, install_done |-> done_idle, clk_i, rst_ni)
  `HWK_ASSERT(install_one_owed_a, install_take |-> !install_owed_q, clk_i, rst_ni)
  `HWK_ASSERT(install_ready_copy_a, install_ready_q == idle_q, clk_i, rst_ni)
  `HWK_ASSERT(idle_flag_a, idle_q |-> !rob_valid && !install_busy && !install_owed_q, clk_i, rst_ni)

endmodule
