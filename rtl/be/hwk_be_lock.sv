`include "hwk_assert.svh"

module hwk_be_lock
  import hwk_pkg::*;
  import hwk_lock_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  lfsr_state_t [LfsrW-1:0] jump_row_i,
    input  logic                    clear_valid_i,
    input  install_t                clear_i,
    input  logic                    dump_valid_i,
    input  lock_in_t                dump_i,
    output logic                    dump_credit_o,
    output logic                    lock_valid_o,
    output lock_out_t               lock_o,
    input  logic                    ho_valid_i,
    input  ho_in_t                  ho_i,
    output logic                    ho_credit_o,
    output logic                    ho_valid_o,
    output ho_out_t                 ho_o,
    input  reg_req_t                reg_req_i,
    output reg_rsp_t                reg_rsp_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // dumps waiting for the lock unit
  logic dump_fifo_ready;
  logic [LockCreditW-1:0] dump_count;
  logic dump_waiting;
  lock_in_t dump_head;
  logic dump_take;
  logic lock_in_ready;

  hwk_fifo_sync #(
      .Width($bits(lock_in_t)),
      .Depth(LockCredits)
  ) u_dump_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (dump_valid_i),
      .in_ready_o (dump_fifo_ready),
      .in_data_i  (dump_i),
      .out_valid_o(dump_waiting),
      .out_ready_i(lock_in_ready),
      .out_data_o (dump_head),
      .count_o    (dump_count)
  );

  assign dump_take = dump_waiting && lock_in_ready;

  // handover inputs waiting for the sequencer
  logic ho_fifo_ready;
  logic [HoCreditW-1:0] ho_count;
  logic ho_waiting;
  ho_in_t ho_head;
  logic ho_take;
  logic ho_in_ready;

  hwk_fifo_sync #(
      .Width($bits(ho_in_t)),
      .Depth(HoCredits)
  ) u_ho_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (ho_valid_i),
      .in_ready_o (ho_fifo_ready),
      .in_data_i  (ho_i),
      .out_valid_o(ho_waiting),
      .out_ready_i(ho_in_ready),
      .out_data_o (ho_head),
      .count_o    (ho_count)
  );

  assign ho_take = ho_waiting && ho_in_ready;

  // lock detectors, c/n0 and the handover sequencer
  logic ho_out_valid;
  ho_out_t ho_out;

  hwk_lock_top u_lock (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clear_valid_i   (clear_valid_i),
      .clear_chan_i    (clear_i.chan),
      .clear_mode_i    (clear_i.ctl.mode),
      .clear_hold_i    (clear_i.ctl.hold),
      .clear_cl_reset_i(clear_i.ctl.cl_reset),
      .jump_row_i      (jump_row_i),
      .in_valid_i      (dump_waiting),
      .in_ready_o      (lock_in_ready),
      .in_i            (dump_head),
      .out_valid_o     (lock_valid_o),
      .out_o           (lock_o),
      .ho_valid_i      (ho_waiting),
      .ho_ready_o      (ho_in_ready),
      .ho_i            (ho_head),
      .ho_valid_o      (ho_out_valid),
      .ho_o            (ho_out),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o)
  );

  // credits and handover results leave through flops
  logic dump_credit_q;
  logic ho_credit_q;
  logic ho_valid_q;
  ho_out_t ho_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      dump_credit_q <= 1'b0;
      ho_credit_q <= 1'b0;
      ho_valid_q <= 1'b0;
    end else begin
      dump_credit_q <= dump_take;
      ho_credit_q <= ho_take;
      ho_valid_q <= ho_out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ho_out_valid) begin
      ho_q <= ho_out;
    end
  end

  assign dump_credit_o = dump_credit_q;
  assign ho_credit_o = ho_credit_q;
  assign ho_valid_o = ho_valid_q;
  assign ho_o = ho_q;

  `HWK_ASSERT(dump_credit_a, dump_valid_i |-> dump_fifo_ready, clk_i, rst_ni)
  `HWK_ASSERT(ho_credit_a, ho_valid_i |-> ho_fifo_ready, clk_i, rst_ni)
  `HWK_ASSERT(clear_idle_a, clear_valid_i |-> (dump_count == '0) && (ho_count == '0), clk_i, rst_ni)

endmodule
