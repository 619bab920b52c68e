`include "hwk_assert.svh"

module hwk_be_ctx_buf
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     entry_dump_i,
    input  dump_ctx_t                entry_ctx_i,
    input  logic                     lock_send_i,
    input  logic       [3*DiscW-1:0] disc_i,
    input  logic                     filter_issue_i,
    input  lock_out_t                lock_i,
    input  logic                     issue_pop_i,
    input  logic                     ho_mode_valid_i,
    input  chan_mode_e               ho_mode_i,
    input  ho_report_t               ho_report_i,
    input  logic                     done_pop_i,
    output dump_ctx_t                lock_ctx_o,
    output dump_ctx_t                filter_ctx_o,
    output dump_ctx_t                issue_ctx_o,
    output dump_ctx_t                done_ctx_o
);

  dump_ctx_t dump_ctx_q[RobDepth];
  logic [RobPtrW-1:0] write_ptr_q;
  logic [RobPtrW-1:0] lock_ptr_q;
  logic [RobPtrW-1:0] filter_ptr_q;
  logic [RobPtrW-1:0] issue_ptr_q;
  logic [RobPtrW-1:0] done_ptr_q;

  always_ff @(posedge clk_i) begin
    if (entry_dump_i) begin
      dump_ctx_q[write_ptr_q] <= entry_ctx_i;
    end
    if (lock_send_i) begin
      {dump_ctx_q[lock_ptr_q].phase_err, dump_ctx_q[lock_ptr_q].code_err,
       dump_ctx_q[lock_ptr_q].freq_err} <= disc_i;
    end
    if (filter_issue_i) begin
      dump_ctx_q[filter_ptr_q].lock <= lock_i;
    end
    if (issue_pop_i) begin
      dump_ctx_q[issue_ptr_q].ho_mode_valid <= ho_mode_valid_i;
      dump_ctx_q[issue_ptr_q].ho_mode <= ho_mode_i;
      dump_ctx_q[issue_ptr_q].handover <= ho_report_i;
    end
  end

  // one pointer per step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      lock_ptr_q   <= '0;
      filter_ptr_q <= '0;
      issue_ptr_q  <= '0;
      done_ptr_q   <= '0;
    end else begin
      write_ptr_q  <= write_ptr_q + RobPtrW'(entry_dump_i);
      lock_ptr_q   <= lock_ptr_q + RobPtrW'(lock_send_i);
      filter_ptr_q <= filter_ptr_q + RobPtrW'(filter_issue_i);
      issue_ptr_q  <= issue_ptr_q + RobPtrW'(issue_pop_i);
      done_ptr_q   <= done_ptr_q + RobPtrW'(done_pop_i);
    end
  end

  assign lock_ctx_o   = dump_ctx_q[lock_ptr_q];
  assign filter_ctx_o = dump_ctx_q[filter_ptr_q];
  assign issue_ctx_o  = dump_ctx_q[issue_ptr_q];
  assign done_ctx_o   = dump_ctx_q[done_ptr_q];

  `HWK_ASSERT_KNOWN(pointers_known_a, {write_ptr_q, lock_ptr_q, filter_ptr_q, issue_ptr_q,
                                       done_ptr_q}, clk_i, rst_ni)

endmodule
