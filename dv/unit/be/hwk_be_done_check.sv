`include "hwk_assert.svh"

module hwk_be_done_check
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_be_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         rob_valid_i,
    input rob_entry_t   rob_head_i,
    input logic         rob_pop_o,
    input logic         result_valid_i,
    input loop_result_t result_i,
    input logic         issue_pop_o,
    input dump_ctx_t    retire_ctx_i,
    input logic         pop_o,
    input logic         op_valid_o,
    input logic         op_ready_i,
    input logic         op_done_i,
    input loop_state_t  state_wdata_o
);

  localparam int unsigned SeqW = 3;
  localparam int unsigned Slots = 2 ** SeqW;
  localparam int unsigned OpsW = 4;

  // issued dumps with their results and update counts, in issue order
  logic         [SeqW-1:0] issued_q;
  logic         [SeqW-1:0] retired_q;
  logic         [OpsW-1:0] ops_taken_q;
  logic         [OpsW-1:0] ops_done_q;
  logic         [OpsW-1:0] ops_owed_q;
  logic         [OpsW-1:0] ops_issued_q;
  logic         [OpsW-1:0] ops_out;
  logic                    op_accept;
  loop_result_t            result_q     [Slots];
  logic         [OpsW-1:0] ops_q        [Slots];

  assign op_accept = op_valid_o && op_ready_i;
  assign ops_out   = ops_taken_q - ops_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q     <= '0;
      retired_q    <= '0;
      ops_taken_q  <= '0;
      ops_done_q   <= '0;
      ops_owed_q   <= '0;
      ops_issued_q <= '0;
    end else begin
      ops_taken_q <= ops_taken_q + OpsW'(op_accept);
      if (op_done_i && (ops_out != '0)) begin
        ops_done_q <= ops_done_q + 1'b1;
      end
      if (issue_pop_o) begin
        issued_q     <= issued_q + 1'b1;
        ops_issued_q <= ops_taken_q + OpsW'(op_accept);
      end
      if (pop_o) begin
        retired_q  <= retired_q + 1'b1;
        ops_owed_q <= ops_owed_q + ops_q[retired_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_pop_o) begin
      result_q[issued_q] <= result_i;
      ops_q[issued_q]    <= ops_taken_q + OpsW'(op_accept) - ops_issued_q;
    end
  end

  logic         retire_stale;
  loop_result_t retire_result;

  assign retire_stale  = rob_valid_i && (rob_head_i.kind == EntryDump) && rob_head_i.stale;
  assign retire_result = result_q[retired_q];

  `HWK_ASSERT(done_issue_a, issue_pop_o |-> result_valid_i, clk_i, rst_ni)
  `HWK_ASSERT(done_release_a,
              rob_pop_o && rob_valid_i && (rob_head_i.kind == EntryDump) && !retire_stale |-> pop_o,
              clk_i, rst_ni)
  `HWK_ASSERT(done_issued_a, pop_o |-> (issued_q != retired_q), clk_i, rst_ni)
  `HWK_ASSERT(done_written_a, pop_o |-> (OpsW'(ops_done_q - ops_owed_q) >= ops_q[retired_q]),
              clk_i, rst_ni)
  `HWK_ASSERT(
      done_result_a,
      pop_o && !retire_ctx_i.hold |-> (state_wdata_o.accel == retire_result.accel) && (state_wdata_o.freq == retire_result.freq) && (state_wdata_o.code == retire_result.code) && (state_wdata_o.rate == retire_result.carr_rate),
      clk_i, rst_ni)

endmodule

bind hwk_be_done hwk_be_done_check u_check (.*);
