`include "hwk_assert.svh"

module hwk_be_done
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_lock_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                rob_valid_i,
    input  rob_entry_t          rob_head_i,
    output logic                rob_pop_o,
    output logic                token_o,
    output logic                marker_o,
    output logic                release_o,
    input  dump_ctx_t           issue_ctx_i,
    input  logic                result_valid_i,
    input  loop_result_t        result_i,
    input  ho_out_t             ho_i,
    output logic                issue_pop_o,
    input  dump_ctx_t           retire_ctx_i,
    output logic                pop_o,
    output channel_t            partner_o,
    input  chan_cfg_t           partner_cfg_i,
    input  logic                inst_op_valid_i,
    output logic                op_valid_o,
    input  logic                op_ready_i,
    output ctl_op_t             op_o,
    input  logic                op_done_i,
    output logic                split_valid_o,
    input  logic                split_out_valid_i,
    input  logic signed  [32:0] split_quot_i,
    input  aid_rem_t            split_rem_i,
    output logic                state_we_o,
    output channel_t            state_addr_o,
    output loop_state_t         state_wdata_o,
    output logic                idle_o
);

  localparam int unsigned RetireDepth = 2;
  localparam int unsigned OpCountW = 2;
  localparam int unsigned DoneCountW = 3;
  localparam int unsigned RetireCountW = $clog2(RetireDepth + 1);

  typedef struct packed {
    logic [OpCountW-1:0] ops;
    accel_t              accel;
    wide_t               freq;
    wide_t               code;
    carr_rate_t          carr_rate;
  } retire_t;

  typedef enum logic [1:0] {
    IssueIdle,
    IssueOwn,
    IssuePartner
  } issue_state_e;

  // updates of each dump go out in queue order without waiting for the dump before it to
  // retire
  issue_state_e issue_state_q;
  logic partner_write;
  logic split_ready_q;
  carr_rate_t split_quot_q;
  aid_rem_t split_rem_q;
  logic op_accept;
  logic retire_in_ready;
  logic retire_push;
  retire_t retire_in;

  assign partner_o = issue_ctx_i.l2 ? issue_ctx_i.chan
      : channel_t'(32'(issue_ctx_i.chan) + NumL1Channels);
  assign partner_write = !issue_ctx_i.l2 && partner_cfg_i.active && partner_cfg_i.aid_on;
  assign op_accept = op_valid_o && op_ready_i;
  // the split starts with the loop results, so that it is ready by the time the dump's own
  // update is written
  assign split_valid_o = (issue_state_q == IssueIdle) && result_valid_i && retire_in_ready
      && !issue_ctx_i.hold && partner_write;
  assign op_valid_o = ((issue_state_q == IssueOwn)
      || ((issue_state_q == IssuePartner) && split_ready_q)) && !inst_op_valid_i;

  always_comb begin
    retire_push = 1'b0;
    retire_in = '{
        ops: '0,
        accel: result_i.accel,
        freq: result_i.freq,
        code: result_i.code,
        carr_rate: result_i.carr_rate
    };
    unique case (issue_state_q)
      IssueIdle: begin
        retire_push = result_valid_i && retire_in_ready && issue_ctx_i.hold;
      end
      IssueOwn: begin
        retire_push   = op_accept && !partner_write;
        retire_in.ops = OpCountW'(1);
      end
      IssuePartner: begin
        retire_push   = op_accept;
        retire_in.ops = OpCountW'(2);
      end
      default: ;
    endcase
  end

  assign issue_pop_o = retire_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_state_q <= IssueIdle;
      split_ready_q <= 1'b0;
    end else begin
      if (split_out_valid_i) begin
        split_ready_q <= 1'b1;
      end else if (split_valid_o) begin
        split_ready_q <= 1'b0;
      end
      unique case (issue_state_q)
        IssueIdle: begin
          if (result_valid_i && retire_in_ready && !issue_ctx_i.hold) begin
            issue_state_q <= IssueOwn;
          end
        end
        IssueOwn: begin
          if (op_accept) begin
            issue_state_q <= partner_write ? IssuePartner : IssueIdle;
          end
        end
        IssuePartner: begin
          if (op_accept) begin
            issue_state_q <= IssueIdle;
          end
        end
        default: issue_state_q <= IssueIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_out_valid_i) begin
      split_quot_q <= carr_rate_t'(split_quot_i);
      split_rem_q  <= split_rem_i;
    end
  end

  always_comb begin
    op_o = '0;
    op_o.eff = issue_ctx_i.tag.block[BlockTagW-1:0] + 1'b1;
    op_o.l2 = issue_ctx_i.l2;
    if (issue_state_q == IssuePartner) begin
      op_o.kind = OpAidTerms;
      op_o.chan = partner_o;
      op_o.gen = partner_cfg_i.gen;
      op_o.aid_q = split_quot_q;
      op_o.aid_r = split_rem_q;
      op_o.l2 = 1'b1;
    end else begin
      op_o.kind = OpDump;
      op_o.chan = issue_ctx_i.chan;
      op_o.gen = issue_ctx_i.gen;
      op_o.carr_rate = result_i.carr_rate;
      op_o.code_part = result_i.code_part;
      op_o.doppler = result_i.doppler;
      op_o.step_valid = issue_ctx_i.lock.align_valid;
      op_o.period_adj = issue_ctx_i.lock.period_adj;
      op_o.int_len = issue_ctx_i.lock.int_len;
      op_o.ho = ho_i;
    end
  end

  // issued dumps waiting for their updates
  logic retire_valid;
  retire_t retire_head;
  logic [RetireCountW-1:0] retire_count;

  hwk_fifo_sync #(
      .Width($bits(retire_t)),
      .Depth(RetireDepth)
  ) u_retire_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (retire_push),
      .in_ready_o (retire_in_ready),
      .in_data_i  (retire_in),
      .out_valid_o(retire_valid),
      .out_ready_i(pop_o),
      .out_data_o (retire_head),
      .count_o    (retire_count)
  );

  // updates accepted but not written, and updates written but not yet retired. An install runs
  // only with both at zero, so its own completions are left out.
  logic [OpCountW-1:0] ops_out_q;
  logic [DoneCountW-1:0] ops_done_q;
  logic dump_op_done;

  assign dump_op_done = op_done_i && (ops_out_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ops_out_q  <= '0;
      ops_done_q <= '0;
    end else begin
      ops_out_q <= ops_out_q + OpCountW'(op_accept) - OpCountW'(dump_op_done);
      ops_done_q <= ops_done_q + DoneCountW'(dump_op_done)
          - (pop_o ? DoneCountW'(retire_head.ops) : '0);
    end
  end

  // retire in queue order once the updates are written
  logic rob_dump;

  assign rob_dump = rob_valid_i && (rob_head_i.kind == EntryDump) && !rob_head_i.stale;
  assign pop_o = rob_dump && retire_valid && (ops_done_q >= DoneCountW'(retire_head.ops));
  assign token_o = rob_valid_i && (rob_head_i.kind == EntryEpoch);
  assign marker_o = rob_valid_i && (rob_head_i.kind == EntryMarker);
  assign release_o = pop_o || (rob_valid_i && (rob_head_i.kind == EntryDump) && rob_head_i.stale);
  assign rob_pop_o = release_o || token_o || marker_o;
  assign state_we_o = pop_o;
  assign state_addr_o = retire_ctx_i.chan;

  always_comb begin
    state_wdata_o = retire_ctx_i.state;
    state_wdata_o.prev_valid = 1'b1;
    state_wdata_o.prev = retire_ctx_i.prompt;
    if (!retire_ctx_i.hold) begin
      state_wdata_o.accel = retire_head.accel;
      state_wdata_o.freq  = retire_head.freq;
      state_wdata_o.code  = retire_head.code;
      state_wdata_o.rate  = retire_head.carr_rate;
    end
  end

  assign idle_o = (issue_state_q == IssueIdle) && !retire_valid && (ops_out_q == '0);

  `HWK_ASSERT(ops_exclusive_a, !(inst_op_valid_i && op_valid_o), clk_i, rst_ni)
  `HWK_ASSERT(ops_bounded_a, (ops_out_q == 2'd3) |-> !op_accept, clk_i, rst_ni)
  `HWK_ASSERT(ops_done_bounded_a, 32'(ops_done_q) <= 2 * 32'(retire_count) + 1, clk_i, rst_ni)
  `HWK_ASSERT(retire_has_dump_a, retire_valid |-> rob_valid_i, clk_i, rst_ni)
  `HWK_ASSERT(result_order_a, issue_pop_o |-> (result_i.chan == issue_ctx_i.chan), clk_i, rst_ni)
  `HWK_ASSERT(retire_order_a, pop_o |-> (rob_head_i.chan == retire_ctx_i.chan), clk_i, rst_ni)

endmodule
