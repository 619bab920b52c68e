`include "hwk_assert.svh"

module hwk_be_arith
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  to_arith_t   in_i,
    output from_arith_t out_o,
    output logic        ctl_rd_valid_o,
    input  logic        ctl_rd_ready_i,
    output channel_t    ctl_rd_chan_o,
    input  logic        ctl_rd_rsp_valid_i,
    input  ctl_ctx_t    ctl_rd_rsp_i,
    output logic        ctl_wr_valid_o,
    input  logic        ctl_wr_ready_i,
    output ctl_write_t  ctl_wr_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // issue slots
  issue_slot_t slot_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (in_i.rephase) begin
      slot_q <= ArithRephaseSlot;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // coefficient sets, a copy of the register block's
  // A set that was never written reads as zeros, as the register block's copy does after reset,
  // because the RAM itself is not cleared.
  logic coef_fetch;
  logic coef_fetch_wait_q;
  logic coef_ready_q;
  logic coef_known_q;
  logic [NumCoefSets-1:0] coef_written_q;
  coef_set_t coef_rdata;
  coef_set_t filter_coef;
  logic filter_pending_q;
  logic filter_start;
  filter_in_t filter_in;

  assign filter_in  = in_i.filter;
  assign coef_fetch = (in_i.filter_valid || coef_fetch_wait_q) && !in_i.coef.valid;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      coef_written_q <= '0;
      coef_fetch_wait_q <= 1'b0;
      coef_ready_q <= 1'b0;
    end else begin
      if (in_i.coef.valid) begin
        coef_written_q[in_i.coef.set_index] <= 1'b1;
      end
      coef_fetch_wait_q <= (in_i.filter_valid || coef_fetch_wait_q) && !coef_fetch;
      coef_ready_q <= coef_fetch || (coef_ready_q && !filter_start);
    end
  end

  always_ff @(posedge clk_i) begin
    if (coef_fetch) begin
      coef_known_q <= coef_written_q[filter_in.set_index];
    end
  end

  hwk_ram_sp #(
      .Depth(NumCoefSets),
      .Width($bits(coef_set_t))
  ) u_coef (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .en_i   (in_i.coef.valid || coef_fetch),
      .we_i   (in_i.coef.valid),
      .addr_i (in_i.coef.valid ? in_i.coef.set_index : filter_in.set_index),
      .wdata_i(in_i.coef.value),
      .rdata_o(coef_rdata)
  );

  assign filter_coef = coef_known_q ? coef_rdata : '0;

  // shared multipliers
  localparam int unsigned NumMulA = 5;
  localparam int unsigned NumMulB = 3;

  mul_req_t [NumMulA-1:0] mul_a_req;
  mul_req_t [NumMulB-1:0] mul_b_req;
  mul_p_t mul_a_p;
  mul_p_t mul_b_p;

  hwk_loop_mul_pair #(
      .NumA(NumMulA),
      .NumB(NumMulB)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .req_a_i(mul_a_req),
      .req_b_i(mul_b_req),
      .p_a_o  (mul_a_p),
      .p_b_o  (mul_b_p)
  );

  // loop filter
  // The sender holds a filter entry until its credit comes back, which is when the filter
  // starts, so the entry is read from the port and not copied here.
  logic filter_ready;
  logic filter_credit_q;
  assign filter_start = filter_pending_q && coef_ready_q && filter_ready && SlotsFilter[slot_q];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      filter_pending_q <= 1'b0;
      filter_credit_q  <= 1'b0;
    end else begin
      filter_pending_q <= in_i.filter_valid || (filter_pending_q && !filter_start);
      filter_credit_q  <= filter_start;
    end
  end

  hwk_loop_filter u_filter (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .valid_i    (filter_start),
      .ready_o    (filter_ready),
      .coef_i     (filter_coef),
      .length_i   (filter_in.length),
      .phase_err_i(filter_in.phase_err),
      .code_err_i (filter_in.code_err),
      .freq_err_i (filter_in.freq_err),
      .accel_i    (filter_in.accel),
      .freq_i     (filter_in.freq),
      .code_i     (filter_in.code),
      .if_rate_i  (filter_in.if_rate),
      .mul_a_o    (mul_a_req[0]),
      .mul_b_o    (mul_b_req[0]),
      .mul_a_i    (mul_a_p),
      .mul_b_i    (mul_b_p),
      .valid_o    (out_o.result_valid),
      .accel_o    (out_o.result.accel),
      .freq_o     (out_o.result.freq),
      .code_o     (out_o.result.code),
      .carr_rate_o(out_o.result.carr_rate),
      .code_part_o(out_o.result.code_part),
      .doppler_o  (out_o.result.doppler)
  );

  // channel of each filter in flight
  // A filter runs 25 cycles and starts at most once a frame, so two are in flight at most. The
  // channel of the oldest is registered every cycle, so it is ready when its result leaves.
  logic [1:0][ChannelW-1:0] flight_chan_q;
  logic flight_wr_q;
  logic flight_rd_q;
  channel_t result_chan_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      flight_wr_q <= 1'b0;
      flight_rd_q <= 1'b0;
    end else begin
      flight_wr_q <= flight_wr_q ^ filter_start;
      flight_rd_q <= flight_rd_q ^ out_o.result_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (filter_start) begin
      flight_chan_q[flight_wr_q] <= filter_in.chan;
    end
    result_chan_q <= flight_chan_q[flight_rd_q];
  end

  assign out_o.result.chan   = result_chan_q;
  assign out_o.filter_credit = filter_credit_q;

  // control-context engine
  // One more operation than the engine holds can be on its way, so that the credit's round trip
  // does not stall the engine. That operation waits in the skid register.
  logic op_ready;
  logic skid_valid_q;
  ctl_op_t skid_q;
  logic ctl_op_valid;
  ctl_op_t ctl_op;

  assign ctl_op_valid = skid_valid_q || in_i.op.valid;
  assign ctl_op = skid_valid_q ? skid_q : in_i.op.op;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_q ? (!op_ready || in_i.op.valid) : (in_i.op.valid && !op_ready);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_i.op.valid && (skid_valid_q || !op_ready)) begin
      skid_q <= in_i.op.op;
    end
  end

  logic op_done;
  channel_t op_chan;
  ctl_fold_t op_fold;
  logic op_done_q;
  channel_t op_chan_q;
  ctl_fold_t op_fold_q;

  hwk_be_ctl u_ctl (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .op_valid_i        (ctl_op_valid),
      .op_ready_o        (op_ready),
      .op_i              (ctl_op),
      .slot_i            (slot_q),
      .mul_a_o           (mul_a_req[1]),
      .mul_b_o           (mul_b_req[1]),
      .mul_a_i           (mul_a_p),
      .mul_b_i           (mul_b_p),
      .done_o            (op_done),
      .chan_o            (op_chan),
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

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      op_done_q <= 1'b0;
    end else begin
      op_done_q <= op_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_done) begin
      op_chan_q <= op_chan;
      op_fold_q <= op_fold;
    end
  end

  assign out_o.op = '{done: op_done_q, chan: op_chan_q, fold: op_fold_q};

  // aiding split
  // The request is registered at the part's input, because the split scales it by 60 on its way
  // in, which is too deep for the input budget of a part port.
  logic split_ready;
  logic split_install;
  logic split_valid_q;
  logic split_install_q;
  logic signed [32:0] split_doppler_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else begin
      split_valid_q <= in_i.split.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_i.split.valid) begin
      split_install_q <= in_i.split.install;
      split_doppler_q <= in_i.split.doppler;
    end
  end

  hwk_loop_aid_split #(
      .TagW(1)
  ) u_split (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .valid_i  (split_valid_q),
      .ready_o  (split_ready),
      .doppler_i(split_doppler_q),
      .tag_i    (split_install_q),
      .slot_i   (slot_q),
      .mul_a_o  (mul_a_req[2]),
      .mul_b_o  (mul_b_req[2]),
      .mul_a_i  (mul_a_p),
      .mul_b_i  (mul_b_p),
      .valid_o  (out_o.split.valid),
      .quot_o   (out_o.split.quot),
      .rem_o    (out_o.split.rem),
      .tag_o    (split_install)
  );

  assign out_o.split.install = split_install;

  // install products
  logic fold_start_q;
  logic init_start_q;
  aid_rem_t fold_rem_q;
  doppler_t init_doppler_q;
  logic init_l2_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fold_start_q <= 1'b0;
      init_start_q <= 1'b0;
    end else begin
      fold_start_q <= in_i.inst.fold_valid;
      init_start_q <= in_i.inst.init_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_i.inst.fold_valid) begin
      fold_rem_q <= in_i.inst.rem;
    end
    if (in_i.inst.init_valid) begin
      init_doppler_q <= in_i.inst.doppler;
      init_l2_q <= in_i.inst.l2;
    end
  end

  logic fold_done;
  logic init_done;
  logic fold_done_q;
  logic init_done_q;
  logic fold_back_q;
  logic init_back_q;
  logic [15:0] fold_frac;
  mul_p_t init_product;

  hwk_loop_aid_fold #(
      .Slots(SlotsInstFold)
  ) u_inst_fold (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .start_i(fold_start_q),
      .rem_i  (fold_rem_q),
      .slot_i (slot_q),
      .mul_o  (mul_a_req[3]),
      .mul_i  (mul_a_p),
      .valid_o(fold_done),
      .frac_o (fold_frac)
  );

  hwk_loop_mul_port #(
      .Slots(SlotsInstInit)
  ) u_inst_init (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .start_i(init_start_q),
      .slot_i (slot_q),
      .a_i    (mul_a_t'(init_doppler_q)),
      .b_i    (mul_b_t'($signed({1'b0, init_l2_q ? AidScaleL2 : AidScaleL1}))),
      .req_o  (mul_a_req[4]),
      .p_i    (mul_a_p),
      .done_o (init_done),
      .p_o    (init_product)
  );

  // each product goes back once, as its done flag rises
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fold_done_q <= 1'b0;
      init_done_q <= 1'b0;
      fold_back_q <= 1'b0;
      init_back_q <= 1'b0;
    end else begin
      fold_done_q <= fold_done;
      init_done_q <= init_done;
      fold_back_q <= fold_done && !fold_done_q && !fold_start_q;
      init_back_q <= init_done && !init_done_q && !init_start_q;
    end
  end

  assign out_o.inst = '{
          fold_valid: fold_back_q,
          frac: fold_frac,
          init_valid: init_back_q,
          product: init_product
      };

  `HWK_ASSERT(skid_room_a, skid_valid_q && !op_ready |-> !in_i.op.valid, clk_i, rst_ni)
  `HWK_ASSERT(split_free_a, split_valid_q |-> split_ready, clk_i, rst_ni)
  `HWK_ASSERT(filter_one_a, in_i.filter_valid |-> !filter_pending_q, clk_i, rst_ni)
  `HWK_ASSERT(filter_held_a, filter_pending_q |-> $stable(in_i.filter), clk_i, rst_ni)
  `HWK_ASSERT(inst_one_a, !(in_i.inst.fold_valid && in_i.inst.init_valid), clk_i, rst_ni)

endmodule
