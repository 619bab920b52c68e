`include "hwk_assert.svh"

module hwk_be_done
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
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
    input  dump_ctx_t           ctx_i,
    input  logic                result_valid_i,
    input  loop_result_t        result_i,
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

  typedef enum logic [2:0] {
    DoneIdle,
    DoneOwn,
    DonePartner,
    DoneDrain,
    DoneFinish
  } done_state_e;

  done_state_e done_state_q;
  logic rob_dump;
  logic partner_write;
  logic split_ready_q;
  carr_rate_t split_quot_q;
  aid_rem_t split_rem_q;
  logic [1:0] ops_out_q;
  logic op_accept;

  assign rob_dump = rob_valid_i && (rob_head_i.kind == EntryDump) && !rob_head_i.stale;
  assign token_o = rob_valid_i && (rob_head_i.kind == EntryEpoch) && (done_state_q == DoneIdle);
  assign marker_o = rob_valid_i && (rob_head_i.kind == EntryMarker) && (done_state_q == DoneIdle);
  assign partner_o = ctx_i.l2 ? ctx_i.chan : channel_t'(32'(ctx_i.chan) + NumL1Channels);
  assign partner_write = !ctx_i.l2 && partner_cfg_i.active && partner_cfg_i.aid_on;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_state_q <= DoneIdle;
      split_ready_q <= 1'b0;
      ops_out_q <= '0;
    end else begin
      ops_out_q <= ops_out_q + 2'(op_accept) - 2'(op_done_i && (done_state_q != DoneIdle));
      if (split_out_valid_i) begin
        split_ready_q <= 1'b1;
      end else if (split_valid_o) begin
        split_ready_q <= 1'b0;
      end
      unique case (done_state_q)
        DoneIdle: begin
          if (rob_dump && result_valid_i) begin
            done_state_q <= ctx_i.hold ? DoneFinish : DoneOwn;
          end
        end
        DoneOwn: begin
          if (op_accept) begin
            done_state_q <= partner_write ? DonePartner : DoneDrain;
          end
        end
        DonePartner: begin
          if (op_accept) begin
            done_state_q <= DoneDrain;
          end
        end
        DoneDrain: begin
          if ((ops_out_q == 2'd0) || ((ops_out_q == 2'd1) && op_done_i)) begin
            done_state_q <= DoneFinish;
          end
        end
        DoneFinish: begin
          done_state_q <= DoneIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (split_out_valid_i) begin
      split_quot_q <= carr_rate_t'(split_quot_i);
      split_rem_q  <= split_rem_i;
    end
  end

  // the partner update reads its context while the own update merges, and the split of the
  // new l1 doppler runs meanwhile
  assign op_accept = op_valid_o && op_ready_i;
  assign split_valid_o = (done_state_q == DoneOwn) && op_accept && !ctx_i.l2;
  assign op_valid_o = ((done_state_q == DoneOwn) || ((done_state_q == DonePartner) && split_ready_q))
      && !inst_op_valid_i;

  always_comb begin
    op_o = '0;
    op_o.eff = ctx_i.tag.block[BlockTagW-1:0] + 1'b1;
    op_o.l2 = ctx_i.l2;
    if (done_state_q == DonePartner) begin
      op_o.kind = OpAidTerms;
      op_o.chan = partner_o;
      op_o.gen = partner_cfg_i.gen;
      op_o.aid_q = split_quot_q;
      op_o.aid_r = split_rem_q;
      op_o.l2 = 1'b1;
    end else begin
      op_o.kind = OpDump;
      op_o.chan = ctx_i.chan;
      op_o.gen = ctx_i.gen;
      op_o.carr_rate = result_i.carr_rate;
      op_o.code_part = result_i.code_part;
      op_o.doppler = result_i.doppler;
      op_o.step_valid = ctx_i.lock.align_valid;
      op_o.period_adj = ctx_i.lock.period_adj;
      op_o.int_len = ctx_i.lock.int_len;
    end
  end

  // finish a dump with its state, report and release
  assign pop_o = (done_state_q == DoneFinish);
  assign state_we_o = pop_o;
  assign state_addr_o = ctx_i.chan;

  always_comb begin
    state_wdata_o = ctx_i.state;
    state_wdata_o.prev_valid = 1'b1;
    state_wdata_o.prev = ctx_i.prompt;
    if (!ctx_i.hold) begin
      state_wdata_o.accel = result_i.accel;
      state_wdata_o.freq  = result_i.freq;
      state_wdata_o.code  = result_i.code;
      state_wdata_o.rate  = result_i.carr_rate;
    end
  end

  assign release_o = pop_o || (rob_valid_i && (rob_head_i.kind == EntryDump) && rob_head_i.stale
      && (done_state_q == DoneIdle));
  assign rob_pop_o = release_o || token_o || marker_o;
  assign idle_o = (done_state_q == DoneIdle);

  `HWK_ASSERT(ops_exclusive_a, !(inst_op_valid_i && op_valid_o), clk_i, rst_ni)
  `HWK_ASSERT(ops_bounded_a, ops_out_q != 2'd3, clk_i, rst_ni)
  `HWK_ASSERT(release_order_a, pop_o |-> rob_dump, clk_i, rst_ni)

endmodule
