`include "hwk_assert.svh"

module hwk_be_install
  import hwk_pkg::*;
  import hwk_loop_pkg::*;
  import hwk_be_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 install_take_i,
    input  install_t             install_i,
    input  carr_rate_t           l1_if_rate_i,
    input  carr_rate_t           l2_if_rate_i,
    output channel_t             peer_chan_o,
    input  chan_cfg_t            peer_cfg_i,
    output logic                 busy_o,
    output logic                 done_o,
    output logic                 state_en_o,
    output logic                 state_we_o,
    output channel_t             state_addr_o,
    output loop_state_t          state_wdata_o,
    input  loop_state_t          state_rdata_i,
    output logic                 split_valid_o,
    output logic signed   [32:0] split_doppler_o,
    input  logic                 split_out_valid_i,
    input  logic signed   [32:0] split_quot_i,
    input  aid_rem_t             split_rem_i,
    output logic                 op_valid_o,
    input  logic                 op_ready_i,
    output ctl_op_t              op_o,
    input  logic                 op_done_i,
    input  ctl_fold_t            op_fold_i,
    output inst_mul_in_t         mul_o,
    input  inst_mul_out_t        mul_i,
    output logic                 aid_on_valid_o,
    output channel_t             aid_on_chan_o,
    output logic                 aid_on_o
);


  typedef enum logic [3:0] {
    InstIdle,
    InstPeerRead,
    InstPeerData,
    InstSplit,
    InstCalc,
    InstOp,
    InstOpWait,
    InstFoldWrite,
    InstInit,
    InstInitWrite
  } inst_state_e;

  typedef enum logic [1:0] {
    PeerNone,
    PeerTerms,
    PeerOn,
    PeerOff
  } peer_action_e;

  inst_state_e state_q;
  install_t inst_q;
  logic l2_q;
  channel_t peer_q;
  loop_state_t peer_state_q;
  peer_action_e action_q;
  logic aid_new_q;
  carr_rate_t quot_q;
  aid_rem_t rem_q;

  logic l2;
  channel_t peer;
  chan_cfg_t peer_cfg;
  logic l1_source_ok;
  logic peer_ok;

  assign l2 = (32'(inst_q.chan) >= NumL1Channels);
  assign peer = l2 ? channel_t'(32'(inst_q.chan) - NumL1Channels)
                   : channel_t'(32'(inst_q.chan) + NumL1Channels);
  assign peer_chan_o = peer_q;
  assign peer_cfg = peer_cfg_i;
  assign l1_source_ok = peer_cfg.active && (peer_cfg.mode == ModeCa);
  assign peer_ok = peer_cfg.active;

  // action on the partner channel, decided once its state is read
  peer_action_e action;
  logic want_split;

  always_comb begin
    action = PeerNone;
    want_split = 1'b0;
    if (l2_q) begin
      if (inst_q.ctl.cur.aid_en && (inst_q.ctl.mode != ModeOff)) begin
        action = PeerTerms;
        want_split = l1_source_ok;
      end
    end else if (peer_ok) begin
      if ((inst_q.ctl.mode != ModeOff) && peer_cfg.aid_want) begin
        action = peer_cfg.aid_on ? PeerTerms : PeerOn;
        want_split = 1'b1;
      end else if ((inst_q.ctl.mode == ModeOff) && peer_cfg.aid_on) begin
        action = PeerOff;
      end
    end
  end

  // the fold and the initial product start on the first cycle of their states
  logic calc_start_q;
  logic init_start_q;

  // turning aiding on subtracts the terms from the l2 frequency integrator
  // The fold and the initial product come from the arithmetic part, each with its own flag.
  logic [15:0] fold_frac;
  logic fold_valid;
  wide_t on_whole;
  wide_t on_sum;
  logic init_done;
  mul_p_t init_product;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid <= 1'b0;
      init_done  <= 1'b0;
    end else begin
      if (calc_start_q) begin
        fold_valid <= 1'b0;
      end else if (mul_i.fold_valid) begin
        fold_valid <= 1'b1;
      end
      if (init_start_q) begin
        init_done <= 1'b0;
      end else if (mul_i.init_valid) begin
        init_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_i.fold_valid) begin
      fold_frac <= mul_i.frac;
    end
    if (mul_i.init_valid) begin
      init_product <= mul_i.product;
    end
  end

  hwk_loop_add48 u_add_whole (
      .clk_i(clk_i),
      .a_i  (peer_state_q.freq),
      .b_i  (-(wide_t'(quot_q) <<< 16)),
      .sum_o(on_whole)
  );

  hwk_loop_add48 u_add_frac (
      .clk_i(clk_i),
      .a_i  (on_whole),
      .b_i  (-wide_t'({1'b0, fold_frac})),
      .sum_o(on_sum)
  );

  // initial loop state of the installed channel
  carr_rate_t if_rate;
  carr_rate_t own_doppler_q;
  doppler_t init_doppler;
  logic init_start;
  code_rate_t code_offset_q;

  assign if_rate = l2_q ? l2_if_rate_i : l1_if_rate_i;

  assign init_doppler = doppler_t'(inst_q.ctl.cur.carr_rate) - doppler_t'(if_rate)
      + ((l2_q && aid_new_q) ? doppler_t'(quot_q) : doppler_t'(0));

  always_ff @(posedge clk_i) begin
    own_doppler_q <= inst_q.ctl.cur.carr_rate - if_rate;
    code_offset_q <= inst_q.ctl.cur.code_rate - CodeRateNominal - code_rate_t'(init_product >>> 32);
  end

  assign mul_o = '{
          fold_valid: calc_start_q,
          rem: rem_q,
          init_valid: init_start,
          doppler: init_doppler,
          l2: l2_q
      };

  // sequence
  assign init_start = init_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= InstIdle;
      action_q <= PeerNone;
      aid_new_q <= 1'b0;
      calc_start_q <= 1'b0;
      init_start_q <= 1'b0;
    end else begin
      calc_start_q <= 1'b0;
      init_start_q <= 1'b0;
      unique case (state_q)
        InstIdle: begin
          if (install_take_i) begin
            state_q   <= InstPeerRead;
            aid_new_q <= 1'b0;
          end
        end
        InstPeerRead: begin
          state_q <= InstPeerData;
        end
        InstPeerData: begin
          action_q  <= action;
          aid_new_q <= (action != PeerNone) && want_split;
          if (action == PeerNone) begin
            state_q <= InstInit;
            init_start_q <= 1'b1;
          end else if (want_split) begin
            state_q <= InstSplit;
          end else begin
            state_q <= InstOp;
          end
        end
        InstSplit: begin
          if (split_out_valid_i) begin
            state_q <= (action_q == PeerOn) ? InstCalc : InstOp;
            calc_start_q <= (action_q == PeerOn);
          end
        end
        InstCalc: begin
          if (fold_valid && !calc_start_q) begin
            state_q <= InstOp;
          end
        end
        InstOp: begin
          if (op_ready_i) begin
            state_q <= InstOpWait;
          end
        end
        InstOpWait: begin
          if (op_done_i) begin
            if ((action_q == PeerOff) || (action_q == PeerOn)) begin
              state_q <= InstFoldWrite;
            end else begin
              state_q <= InstInit;
              init_start_q <= 1'b1;
            end
          end
        end
        InstFoldWrite: begin
          state_q <= InstInit;
          init_start_q <= 1'b1;
        end
        InstInit: begin
          if (init_done && !init_start_q) begin
            state_q <= InstInitWrite;
          end
        end
        InstInitWrite: begin
          state_q <= InstIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_take_i) begin
      inst_q <= install_i;
      l2_q   <= (32'(install_i.chan) >= NumL1Channels);
    end
    if (state_q == InstPeerRead) begin
      peer_q <= peer;
    end
    if (state_q == InstPeerData) begin
      peer_state_q <= state_rdata_i;
    end
    if ((state_q == InstSplit) && split_out_valid_i) begin
      quot_q <= carr_rate_t'(split_quot_i);
      rem_q  <= split_rem_i;
    end
  end

  // loop-state port
  always_comb begin
    state_en_o = 1'b0;
    state_we_o = 1'b0;
    state_addr_o = peer_q;
    state_wdata_o = peer_state_q;
    unique case (state_q)
      InstPeerRead: begin
        state_en_o   = 1'b1;
        state_addr_o = peer;
      end
      InstFoldWrite: begin
        state_en_o = 1'b1;
        state_we_o = 1'b1;
        state_wdata_o.freq = (action_q == PeerOn) ? on_sum : op_fold_i.freq;
        state_wdata_o.rate = op_fold_i.carr_rate;
      end
      InstInitWrite: begin
        state_en_o = 1'b1;
        state_we_o = 1'b1;
        state_addr_o = inst_q.chan;
        state_wdata_o = '0;
        state_wdata_o.freq = wide_t'(own_doppler_q) <<< 16;
        state_wdata_o.code = wide_t'(signed'(code_offset_q)) <<< 16;
        state_wdata_o.rate = inst_q.ctl.cur.carr_rate;
      end
      InstIdle, InstPeerData, InstSplit, InstCalc, InstOp, InstOpWait, InstInit: begin
      end
    endcase
  end

  // split of the l1 doppler
  assign split_valid_o = (state_q == InstPeerData) && (action != PeerNone) && want_split;
  assign split_doppler_o = 33'(l2_q ? state_rdata_i.rate : inst_q.ctl.cur.carr_rate)
      - 33'(l1_if_rate_i);

  // control-context operation
  always_comb begin
    op_o = '0;
    op_o.eff = inst_q.block;
    op_o.l2 = 1'b1;
    op_o.chan = l2_q ? inst_q.chan : peer_q;
    op_o.gen = l2_q ? inst_q.gen : peer_cfg.gen;
    op_o.freq = peer_state_q.freq;
    op_o.aid_q = quot_q;
    op_o.aid_r = rem_q;
    unique case (action_q)
      PeerOff: begin
        op_o.kind = OpAidOff;
      end
      PeerOn: begin
        op_o.kind = OpAidSet;
        op_o.aid_en = 1'b1;
        op_o.set_carr = 1'b1;
      end
      PeerNone, PeerTerms: begin
        op_o.kind   = OpAidSet;
        op_o.aid_en = aid_new_q;
      end
    endcase
  end

  assign op_valid_o = (state_q == InstOp);

  // aiding in force
  assign aid_on_valid_o = (state_q == InstOp) && op_ready_i;
  assign aid_on_chan_o = op_o.chan;
  assign aid_on_o = (action_q != PeerOff) && aid_new_q;

  assign busy_o = (state_q != InstIdle);
  assign done_o = (state_q == InstInitWrite);

  `HWK_ASSERT(calc_settled_a, (state_q == InstFoldWrite) && (action_q == PeerOn) |-> $past
                              (fold_valid, 2), clk_i, rst_ni)
  `HWK_ASSERT(init_settled_a, (state_q == InstInitWrite) |-> init_done, clk_i, rst_ni)
  `HWK_ASSERT(take_when_idle_a, install_take_i |-> (state_q == InstIdle), clk_i, rst_ni)
  `HWK_ASSERT(split_expected_a, split_out_valid_i && busy_o |-> (state_q == InstSplit), clk_i,
              rst_ni)

endmodule
