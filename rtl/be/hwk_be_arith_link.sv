`include "hwk_assert.svh"

module hwk_be_arith_link
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 rephase_i,
    input  coef_write_t          coef_write_i,
    input  logic                 filter_valid_i,
    input  filter_in_t           filter_i,
    output logic                 filter_credit_o,
    output logic                 result_valid_o,
    output loop_result_t         result_o,
    input  logic                 done_op_valid_i,
    input  ctl_op_t              done_op_i,
    input  logic                 inst_op_valid_i,
    input  ctl_op_t              inst_op_i,
    output logic                 op_room_o,
    output logic                 op_idle_o,
    output logic                 op_done_o,
    output ctl_fold_t            op_fold_o,
    input  logic                 done_split_valid_i,
    input  logic signed   [32:0] done_split_doppler_i,
    input  logic                 inst_split_valid_i,
    input  logic signed   [32:0] inst_split_doppler_i,
    output logic                 split_valid_o,
    output logic signed   [32:0] split_quot_o,
    output aid_rem_t             split_rem_o,
    output logic                 split_install_o,
    input  inst_mul_in_t         inst_mul_i,
    output inst_mul_out_t        inst_mul_o,
    output to_arith_t            to_arith_o,
    input  from_arith_t          from_arith_i
);

  logic rephase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rephase_q <= 1'b0;
    end else begin
      rephase_q <= rephase_i;
    end
  end

  // control-context operations
  // An operation is sent against a credit that comes back when the engine has finished it. The
  // engine holds two operations and the part's skid register one more.
  logic op_valid;
  logic op_send;
  ctl_op_t op;
  logic [OpCreditW-1:0] op_credit_q;
  logic op_send_valid_q;
  ctl_op_t op_send_q;

  assign op_valid = done_op_valid_i || inst_op_valid_i;
  assign op = inst_op_valid_i ? inst_op_i : done_op_i;
  assign op_room_o = (op_credit_q != '0);
  assign op_idle_o = (op_credit_q == OpCreditW'(OpCredits));
  assign op_send = op_valid && op_room_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_credit_q <= OpCreditW'(OpCredits);
      op_send_valid_q <= 1'b0;
    end else begin
      op_credit_q <= op_credit_q - OpCreditW'(op_send) + OpCreditW'(from_arith_i.op.done);
      op_send_valid_q <= op_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_send) begin
      op_send_q <= op;
    end
  end

  // aiding split requests
  logic split_valid;
  logic split_send_valid_q;
  logic split_send_install_q;
  logic signed [32:0] split_send_doppler_q;

  assign split_valid = done_split_valid_i || inst_split_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_send_valid_q <= 1'b0;
    end else begin
      split_send_valid_q <= split_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_valid) begin
      split_send_install_q <= inst_split_valid_i;
      split_send_doppler_q <= inst_split_valid_i ? inst_split_doppler_i : done_split_doppler_i;
    end
  end

  // install products
  logic inst_fold_valid_q;
  logic inst_init_valid_q;
  aid_rem_t inst_rem_q;
  doppler_t inst_doppler_q;
  logic inst_l2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_fold_valid_q <= 1'b0;
      inst_init_valid_q <= 1'b0;
    end else begin
      inst_fold_valid_q <= inst_mul_i.fold_valid;
      inst_init_valid_q <= inst_mul_i.init_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inst_mul_i.fold_valid) begin
      inst_rem_q <= inst_mul_i.rem;
    end
    if (inst_mul_i.init_valid) begin
      inst_doppler_q <= inst_mul_i.doppler;
      inst_l2_q <= inst_mul_i.l2;
    end
  end

  // entries to the part and what comes back
  assign to_arith_o = '{
          rephase: rephase_q,
          coef: coef_write_i,
          filter_valid: filter_valid_i,
          filter: filter_i,
          op: '{valid: op_send_valid_q, op: op_send_q},
          split: '{
              valid: split_send_valid_q,
              install: split_send_install_q,
              doppler: split_send_doppler_q
          },
          inst: '{
              fold_valid: inst_fold_valid_q,
              rem: inst_rem_q,
              init_valid: inst_init_valid_q,
              doppler: inst_doppler_q,
              l2: inst_l2_q
          }
      };

  assign filter_credit_o = from_arith_i.filter_credit;
  assign result_valid_o = from_arith_i.result_valid;
  assign result_o = from_arith_i.result;
  assign op_done_o = from_arith_i.op.done;
  assign op_fold_o = from_arith_i.op.fold;
  assign split_valid_o = from_arith_i.split.valid;
  assign split_quot_o = from_arith_i.split.quot;
  assign split_rem_o = from_arith_i.split.rem;
  assign split_install_o = from_arith_i.split.install;
  assign inst_mul_o = from_arith_i.inst;

  `HWK_ASSERT(op_back_a, from_arith_i.op.done |-> !op_idle_o, clk_i, rst_ni)
  `HWK_ASSERT(op_one_source_a, !(done_op_valid_i && inst_op_valid_i), clk_i, rst_ni)
  `HWK_ASSERT(split_one_source_a, !(done_split_valid_i && inst_split_valid_i), clk_i, rst_ni)

endmodule
