module formal_be_done
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_lock_pkg::*;
  import hwk_be_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  rob_push_i,
    input be_entry_kind_e        rob_kind_i,
    input logic                  rob_stale_i,
    input logic                  dump_hold_i,
    input logic                  dump_l2_i,
    input logic                  dump_aided_i,
    input logic                  track_i,
    input dump_ctx_t             issue_free_i,
    input dump_ctx_t             retire_free_i,
    input chan_cfg_t             partner_free_i,
    input loop_result_t          result_free_i,
    input ho_out_t               ho_i,
    input logic                  op_ready_i,
    input logic                  op_done_i,
    input logic                  split_out_valid_i,
    input logic signed    [32:0] split_quot_i,
    input aid_rem_t              split_rem_i
);

  localparam int unsigned RobSlots = 4;
  localparam int unsigned SeqW = 3;
  localparam int unsigned Slots = 2 ** SeqW;
  localparam int unsigned OpsW = 4;

  // reorder buffer in front of the completion stage, dumps numbered in queue order
  logic           [ SeqW-1:0]           rob_in_q;
  logic           [ SeqW-1:0]           rob_out_q;
  logic           [ SeqW-1:0]           rob_count;
  be_entry_kind_e [Slots-1:0]           rob_kind_q;
  logic           [Slots-1:0]           rob_stale_q;
  logic           [Slots-1:0][SeqW-1:0] rob_dump_q;
  logic                                 rob_valid;
  rob_entry_t                           rob_head;
  logic                                 rob_push;
  logic                                 new_dump;

  // dumps: arrived, with results, issued and retired
  logic           [ SeqW-1:0]           dump_in_q;
  logic           [ SeqW-1:0]           tracked_q;
  logic           [ SeqW-1:0]           issued_q;
  logic           [ SeqW-1:0]           retired_q;
  logic           [Slots-1:0]           hold_q;
  logic           [Slots-1:0]           l2_q;
  logic           [Slots-1:0]           aided_q;

  assign rob_count = rob_in_q - rob_out_q;
  assign rob_valid = (rob_count != '0);
  assign rob_push  = rob_push_i && (32'(rob_count) < RobSlots);
  assign new_dump  = rob_push && (rob_kind_i == EntryDump) && !rob_stale_i;

  always_comb begin
    rob_head       = '0;
    rob_head.kind  = rob_kind_q[rob_out_q];
    rob_head.stale = rob_stale_q[rob_out_q];
    rob_head.chan  = channel_t'(rob_dump_q[rob_out_q]);
  end

  // completion stage
  dump_ctx_t    issue_ctx;
  dump_ctx_t    retire_ctx;
  chan_cfg_t    partner_cfg;
  loop_result_t result;
  logic         result_valid;
  logic         rob_pop;
  logic         token;
  logic         marker;
  logic         release_now;
  logic         issue_pop;
  logic         pop;
  channel_t     partner;
  logic         op_valid;
  ctl_op_t      op;
  logic         split_valid;
  logic         state_we;
  channel_t     state_addr;
  loop_state_t  state_wdata;
  logic         idle;

  assign result_valid = (issued_q != tracked_q);

  always_comb begin
    issue_ctx          = issue_free_i;
    issue_ctx.chan     = channel_t'(issued_q);
    issue_ctx.hold     = hold_q[issued_q];
    issue_ctx.l2       = l2_q[issued_q];
    retire_ctx         = retire_free_i;
    retire_ctx.chan    = channel_t'(retired_q);
    retire_ctx.hold    = hold_q[retired_q];
    partner_cfg        = partner_free_i;
    partner_cfg.active = aided_q[issued_q];
    partner_cfg.aid_on = aided_q[issued_q];
    result             = result_free_i;
    result.accel       = accel_t'(issued_q);
  end

  hwk_be_done dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rob_valid_i      (rob_valid),
      .rob_head_i       (rob_head),
      .rob_pop_o        (rob_pop),
      .token_o          (token),
      .marker_o         (marker),
      .release_o        (release_now),
      .issue_ctx_i      (issue_ctx),
      .result_valid_i   (result_valid),
      .result_i         (result),
      .ho_i             (ho_i),
      .issue_pop_o      (issue_pop),
      .retire_ctx_i     (retire_ctx),
      .pop_o            (pop),
      .partner_o        (partner),
      .partner_cfg_i    (partner_cfg),
      .inst_op_valid_i  (1'b0),
      .op_valid_o       (op_valid),
      .op_ready_i       (op_ready_i),
      .op_o             (op),
      .op_done_i        (op_done_i),
      .split_valid_o    (split_valid),
      .split_out_valid_i(split_out_valid_i),
      .split_quot_i     (split_quot_i),
      .split_rem_i      (split_rem_i),
      .state_we_o       (state_we),
      .state_addr_o     (state_addr),
      .state_wdata_o    (state_wdata),
      .idle_o           (idle)
  );

  logic unused;

  assign unused = ^{token, marker, release_now, partner, op, state_we, state_addr, idle};

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // control-context engine and splitter
  logic [OpsW-1:0] ops_taken_q;
  logic [OpsW-1:0] ops_done_q;
  logic [OpsW-1:0] ops_owed_q;
  logic            split_busy_q;
  logic            op_accept;
  logic [     1:0] ops_needed;

  assign op_accept = op_valid && op_ready_i;
  assign ops_needed = hold_q[retired_q] ? 2'd0 : (!l2_q[retired_q] && aided_q[retired_q]) ? 2'd2 : 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_in_q     <= '0;
      rob_out_q    <= '0;
      dump_in_q    <= '0;
      tracked_q    <= '0;
      issued_q     <= '0;
      retired_q    <= '0;
      ops_taken_q  <= '0;
      ops_done_q   <= '0;
      ops_owed_q   <= '0;
      split_busy_q <= 1'b0;
    end else begin
      if (rob_push) begin
        rob_in_q <= rob_in_q + 1'b1;
      end
      if (rob_pop) begin
        rob_out_q <= rob_out_q + 1'b1;
      end
      if (new_dump) begin
        dump_in_q <= dump_in_q + 1'b1;
      end
      if (track_i && (tracked_q != dump_in_q)) begin
        tracked_q <= tracked_q + 1'b1;
      end
      if (issue_pop) begin
        issued_q <= issued_q + 1'b1;
      end
      if (pop) begin
        retired_q  <= retired_q + 1'b1;
        ops_owed_q <= ops_owed_q + OpsW'(ops_needed);
      end
      ops_taken_q <= ops_taken_q + OpsW'(op_accept);
      ops_done_q  <= ops_done_q + OpsW'(op_done_i);
      if (split_valid) begin
        split_busy_q <= 1'b1;
      end else if (split_out_valid_i) begin
        split_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rob_push) begin
      rob_kind_q[rob_in_q]  <= rob_kind_i;
      rob_stale_q[rob_in_q] <= rob_stale_i;
      rob_dump_q[rob_in_q]  <= dump_in_q;
    end
    if (new_dump) begin
      hold_q[dump_in_q]  <= dump_hold_i;
      l2_q[dump_in_q]    <= dump_l2_i;
      aided_q[dump_in_q] <= dump_aided_i;
    end
  end

  // environment
  // The control-context engine holds two updates and writes them in the order it took them, and
  // the splitter answers each request once.
  always_comb begin
    assume (started_q || !rst_ni);
    assume (rob_kind_i != 2'd3);
    assume (!op_ready_i || (OpsW'(ops_taken_q - ops_done_q) < OpsW'(OpCredits)));
    assume (!op_done_i || (ops_taken_q != ops_done_q));
    assume (!split_out_valid_i || (split_busy_q && !split_valid));
  end

  always_comb begin
    if (rst_ni) begin
      // every dump that is not stale retires once, in queue order, with its own loop results
      // and only after its updates are written
      assert (SeqW'(dump_in_q - retired_q) <= SeqW'(RobSlots));
      assert (!(rob_pop && (rob_head.kind == EntryDump) && !rob_head.stale) || pop);
      assert (!pop || (rob_head.chan == channel_t'(retired_q)));
      assert (!pop || (retired_q != issued_q));
      assert (!pop || retire_ctx.hold || (state_wdata.accel == accel_t'(retired_q)));
      assert (!pop || (OpsW'(ops_done_q - ops_owed_q) >= OpsW'(ops_needed)));
    end
  end

  // induction helpers
  localparam int unsigned AccelLsb = 2 * WideW + 32;
  localparam int unsigned OpsLsb = AccelLsb + AccelW;
  localparam logic [1:0] IssueOwn = 2'd1;
  localparam logic [1:0] IssuePartner = 2'd2;

  function automatic logic [1:0] need(logic [SeqW-1:0] dump);
    return hold_q[dump] ? 2'd0 : (!l2_q[dump] && aided_q[dump]) ? 2'd2 : 2'd1;
  endfunction

  logic [    SeqW-1:0] waiting;
  logic [    OpsW-1:0] owed_now;
  logic [         1:0] state;
  logic                rd_ptr;
  logic [         1:0] fifo_count;

  logic [RobSlots-1:0] window_dump;
  logic [    SeqW-1:0] dumps_ahead [RobSlots+1];

  always_comb begin
    dumps_ahead[0] = retired_q;
    for (int k = 0; k < RobSlots; k++) begin
      window_dump[k] = (k < 32'(rob_count)) && (rob_kind_q[rob_out_q+SeqW'(k)] == EntryDump)
          && !rob_stale_q[rob_out_q+SeqW'(k)];
      dumps_ahead[k+1] = dumps_ahead[k] + SeqW'(window_dump[k]);
    end
  end

  assign waiting = issued_q - retired_q;
  assign state = dut.issue_state_q;
  assign rd_ptr = dut.u_retire_fifo.rd_ptr_q;
  assign fifo_count = dut.u_retire_fifo.count_q;
  assign owed_now = ((waiting != '0) ? OpsW'(need(
      retired_q
  )) : '0) + ((waiting == SeqW'(2)) ? OpsW'(need(
      retired_q + 1'b1
  )) : '0) + ((state == IssuePartner) ? OpsW'(1) : '0);

  always_comb begin
    if (rst_ni) begin
      assert (SeqW'(issued_q - retired_q) <= SeqW'(tracked_q - retired_q));
      assert (SeqW'(tracked_q - retired_q) <= SeqW'(dump_in_q - retired_q));
      assert (32'(rob_count) <= RobSlots);
      assert (dumps_ahead[RobSlots] == dump_in_q);
      for (int k = 0; k < RobSlots; k++) begin
        if (k < 32'(rob_count)) begin
          assert (rob_kind_q[rob_out_q+SeqW'(k)] != 2'd3);
          if (window_dump[k]) begin
            assert (rob_dump_q[rob_out_q+SeqW'(k)] == dumps_ahead[k]);
          end
        end
      end
      assert (waiting <= SeqW'(2));
      assert (32'(fifo_count) == 32'(waiting));
      assert (dut.u_retire_fifo.wr_ptr_q == (rd_ptr ^ fifo_count[0]));
      for (int k = 0; k < 2; k++) begin
        if (k < 32'(fifo_count)) begin
          assert (dut.u_retire_fifo.mem_q[rd_ptr^1'(k)][AccelLsb+:AccelW]
                  == accel_t'(SeqW'(retired_q + SeqW'(k))));
          assert (dut.u_retire_fifo.mem_q[rd_ptr^1'(k)][OpsLsb+:2] == need(retired_q + SeqW'(k)));
        end
      end
      assert (dut.ops_out_q == 2'(ops_taken_q - ops_done_q));
      assert (OpsW'(ops_taken_q - ops_done_q) <= OpsW'(OpCredits));
      assert (32'(dut.ops_done_q) == 32'(OpsW'(ops_done_q - ops_owed_q)));
      assert (OpsW'(ops_taken_q - ops_owed_q) == owed_now);
      assert (state != 2'd3);
      assert ((state == 2'd0) || (result_valid && !hold_q[issued_q] && (waiting < SeqW'(2))));
      assert ((state != IssuePartner) || (!l2_q[issued_q] && aided_q[issued_q]));
    end
  end

endmodule
