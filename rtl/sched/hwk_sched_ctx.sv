`include "hwk_assert.svh"

module hwk_sched_ctx
  import hwk_pkg::*;
  import hwk_sched_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  generation_t [NumChannels-1:0] chan_gen_i,
    input  logic                          pf_req_i,
    input  channel_t                      pf_chan_i,
    output logic                          pf_done_o,
    output ctl_ctx_t                      pf_ctl_o,
    output dyn_ctx_t                      pf_dyn_o,
    input  logic                          inst_req_i,
    input  channel_t                      inst_chan_i,
    input  ctl_ctx_t                      inst_ctl_i,
    input  dyn_ctx_t                      inst_dyn_i,
    output logic                          inst_done_o,
    input  logic                          wb_valid_i,
    output logic                          wb_ready_o,
    input  writeback_t                    wb_i,
    input  logic                          ctl_rd_valid_i,
    output logic                          ctl_rd_ready_o,
    input  channel_t                      ctl_rd_chan_i,
    output logic                          ctl_rd_rsp_valid_o,
    output ctl_ctx_t                      ctl_rd_rsp_o,
    input  logic                          ctl_wr_valid_i,
    output logic                          ctl_wr_ready_o,
    input  ctl_write_t                    ctl_wr_i,
    output logic                          wb_busy_o,
    output logic                          wb_done_o,
    output channel_t                      wb_chan_o,
    output logic                          wb_current_o,
    output logic                          wb_dumped_o,
    output logic                          ctl_wr_done_o,
    output channel_t                      ctl_wr_chan_o,
    output chan_mode_e                    ctl_wr_mode_o
);

  typedef enum logic [2:0] {
    CtlIdle,
    CtlInstall,
    CtlPrefetch,
    CtlBackWrite,
    CtlBackRead
  } ctl_job_e;

  typedef enum logic [1:0] {
    DynIdle,
    DynInstall,
    DynPrefetch,
    DynWriteBack
  } dyn_job_e;

  localparam int unsigned BeatW = 3;

  typedef logic [BeatW-1:0] beat_t;

  typedef struct packed {
    channel_t    chan;
    generation_t gen;
    chan_mode_e  mode;
  } wr_head_t;

  typedef struct packed {
    channel_t    chan;
    generation_t gen;
    logic        dumped;
  } wb_head_t;

  // job completion flags
  logic pf_ctl_done_q;
  logic pf_dyn_done_q;
  logic inst_ctl_done_q;
  logic inst_dyn_done_q;

  assign pf_done_o   = pf_ctl_done_q && pf_dyn_done_q;
  assign inst_done_o = inst_ctl_done_q && inst_dyn_done_q;

  // control context port
  ctl_job_e                 ctl_job_q;
  beat_t                    ctl_beat_q;
  channel_t                 ctl_chan_q;
  logic                     ctl_drop_q;
  ctx_word_t                ctl_first_q;
  ctl_ctx_t                 pf_ctl_q;
  logic                     ctl_en;
  logic                     ctl_we;
  logic      [CtlAddrW-1:0] ctl_addr;
  ctx_word_t                ctl_wdata;
  ctx_word_t                ctl_rdata;
  ctl_job_e                 ctl_grant;
  logic                     ctl_last;
  logic                     rd_pending_q;
  logic                     rd_free_q;
  channel_t                 rd_chan_q;
  logic                     rd_rsp_valid_q;
  ctl_ctx_t                 rd_rsp_q;
  logic                     wr_seen_q;
  wr_head_t                 wr_head_q;
  ctx_word_t                wr_word_q;
  logic                     wr_next;

  always_comb begin
    ctl_grant = CtlIdle;
    if (ctl_job_q == CtlIdle) begin
      if (inst_req_i && !inst_ctl_done_q) begin
        ctl_grant = CtlInstall;
      end else if (pf_req_i && !pf_ctl_done_q) begin
        ctl_grant = CtlPrefetch;
      end else if (wr_seen_q) begin
        ctl_grant = CtlBackWrite;
      end else if (rd_pending_q) begin
        ctl_grant = CtlBackRead;
      end
    end
  end

  always_comb begin
    ctl_en = 1'b0;
    ctl_we = 1'b0;
    ctl_wdata = '0;
    ctl_last = 1'b0;
    case (ctl_job_q)
      CtlInstall: begin
        ctl_en = 1'b1;
        ctl_we = 1'b1;
        ctl_wdata = inst_ctl_i[32'(ctl_beat_q[0])*CtxWordW+:CtxWordW];
        ctl_last = (ctl_beat_q == beat_t'(CtlWords - 1));
      end
      CtlPrefetch, CtlBackRead: begin
        ctl_en   = (32'(ctl_beat_q) < CtlWords);
        ctl_last = (ctl_beat_q == beat_t'(CtlWords));
      end
      CtlBackWrite: begin
        ctl_en = !ctl_drop_q;
        ctl_we = 1'b1;
        ctl_wdata = wr_word_q;
        ctl_last = (ctl_beat_q == beat_t'(CtlWords - 1));
      end
      CtlIdle: ;
      default: ;
    endcase
    ctl_addr = {ctl_chan_q, ctl_beat_q[0]};
  end

  // back-end write port
  // The transfer is sampled into flops and granted from them, one cycle after
  // its valid rises. The port holds the payload until the ready, so each word
  // is taken from the port in the cycle before its write.
  assign wr_next = (ctl_job_q != CtlIdle) && !ctl_beat_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_seen_q <= 1'b0;
    end else begin
      wr_seen_q <= ctl_wr_valid_i && !ctl_wr_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_head_q <= '{chan: ctl_wr_i.chan, gen: ctl_wr_i.gen, mode: ctl_wr_i.ctl.mode};
    wr_word_q <= ctl_wr_i.ctl[32'(wr_next)*CtxWordW+:CtxWordW];
  end

  // registered from the next beat, so the ready keeps its cycle
  logic ctl_wr_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_wr_ready_q <= 1'b0;
    end else begin
      ctl_wr_ready_q <= (ctl_job_q == CtlBackWrite) && !ctl_last &&
          (32'(ctl_beat_q) + 1 == CtlWords - 1);
    end
  end

  assign ctl_wr_ready_o = ctl_wr_ready_q;

  // back-end reads
  // A read request waits in a register until it is granted, and the answer
  // leaves from a register one cycle after the second word is read. The port
  // budgets leave no room for the grant or the RAM read. The ready has its own
  // register, reset low, because the inverted pending flag would accept a
  // request while the unit is in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q <= 1'b0;
      rd_free_q <= 1'b0;
      rd_chan_q <= '0;
      rd_rsp_valid_q <= 1'b0;
    end else begin
      if (ctl_grant == CtlBackRead) begin
        rd_pending_q <= 1'b0;
        rd_free_q <= 1'b1;
      end else if (ctl_rd_valid_i && ctl_rd_ready_o) begin
        rd_pending_q <= 1'b1;
        rd_free_q <= 1'b0;
      end else begin
        rd_free_q <= !rd_pending_q;
      end
      if (!rd_pending_q) begin
        rd_chan_q <= ctl_rd_chan_i;
      end
      rd_rsp_valid_q <= (ctl_job_q == CtlBackRead) && ctl_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((ctl_job_q == CtlBackRead) && ctl_last) begin
      rd_rsp_q <= {ctl_rdata, ctl_first_q};
    end
  end

  assign ctl_rd_ready_o = rd_free_q;
  assign ctl_rd_rsp_valid_o = rd_rsp_valid_q;
  assign ctl_rd_rsp_o = rd_rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_job_q <= CtlIdle;
      ctl_beat_q <= '0;
      ctl_chan_q <= '0;
      ctl_drop_q <= 1'b0;
      pf_ctl_done_q <= 1'b0;
      inst_ctl_done_q <= 1'b0;
    end else begin
      if (ctl_job_q == CtlIdle) begin
        ctl_job_q  <= ctl_grant;
        ctl_beat_q <= '0;
        case (ctl_grant)
          CtlInstall: ctl_chan_q <= inst_chan_i;
          CtlPrefetch: ctl_chan_q <= pf_chan_i;
          CtlBackWrite: begin
            ctl_chan_q <= wr_head_q.chan;
            ctl_drop_q <= (wr_head_q.gen != chan_gen_i[wr_head_q.chan]);
          end
          CtlBackRead: ctl_chan_q <= rd_chan_q;
          CtlIdle: ;
          default: ;
        endcase
      end else if (ctl_last) begin
        ctl_job_q <= CtlIdle;
      end else begin
        ctl_beat_q <= ctl_beat_q + 1'b1;
      end

      if (pf_done_o) begin
        pf_ctl_done_q <= 1'b0;
      end else if (ctl_job_q == CtlPrefetch && ctl_last) begin
        pf_ctl_done_q <= 1'b1;
      end

      if (inst_done_o) begin
        inst_ctl_done_q <= 1'b0;
      end else if (ctl_job_q == CtlInstall && ctl_last) begin
        inst_ctl_done_q <= 1'b1;
      end
    end
  end

  // read data capture
  always_ff @(posedge clk_i) begin
    if ((ctl_job_q == CtlPrefetch || ctl_job_q == CtlBackRead) && ctl_beat_q == beat_t'(1)) begin
      ctl_first_q <= ctl_rdata;
    end
    if (ctl_job_q == CtlPrefetch && ctl_last) begin
      pf_ctl_q <= {ctl_rdata, ctl_first_q};
    end
  end

  hwk_ram_sp #(
      .Depth(NumChannels * CtlWords),
      .Width(CtxWordW)
  ) u_ctl_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ctl_en),
      .we_i   (ctl_we),
      .addr_i (ctl_addr),
      .wdata_i(ctl_wdata),
      .rdata_o(ctl_rdata)
  );

  // dynamic context port
  dyn_job_e                 dyn_job_q;
  beat_t                    dyn_beat_q;
  channel_t                 dyn_chan_q;
  logic                     dyn_drop_q;
  dyn_ctx_t                 pf_dyn_q;
  logic                     dyn_en;
  logic                     dyn_we;
  logic      [DynAddrW-1:0] dyn_addr;
  ctx_word_t                dyn_wdata;
  ctx_word_t                dyn_rdata;
  dyn_job_e                 dyn_grant;
  logic                     dyn_last;
  logic      [         1:0] dyn_word;
  logic                     wb_seen_q;
  wb_head_t                 wb_head_q;
  ctx_word_t                wb_word_q;
  logic      [         1:0] wb_next;

  assign dyn_word = dyn_beat_q[1:0];

  always_comb begin
    dyn_grant = DynIdle;
    if (dyn_job_q == DynIdle) begin
      if (inst_req_i && !inst_dyn_done_q) begin
        dyn_grant = DynInstall;
      end else if (pf_req_i && !pf_dyn_done_q) begin
        dyn_grant = DynPrefetch;
      end else if (wb_seen_q) begin
        dyn_grant = DynWriteBack;
      end
    end
  end

  always_comb begin
    dyn_en = 1'b0;
    dyn_we = 1'b0;
    dyn_wdata = '0;
    dyn_last = 1'b0;
    case (dyn_job_q)
      DynInstall: begin
        dyn_en = 1'b1;
        dyn_we = 1'b1;
        dyn_wdata = inst_dyn_i[32'(dyn_word)*CtxWordW+:CtxWordW];
        dyn_last = (dyn_beat_q == beat_t'(DynWords - 1));
      end
      DynPrefetch: begin
        dyn_en   = (32'(dyn_beat_q) < DynWords);
        dyn_last = (dyn_beat_q == beat_t'(DynWords));
      end
      DynWriteBack: begin
        dyn_en = !dyn_drop_q;
        dyn_we = 1'b1;
        dyn_wdata = wb_word_q;
        dyn_last = (dyn_beat_q == beat_t'(DynWords - 1));
      end
      DynIdle: ;
      default: ;
    endcase
    dyn_addr = {dyn_chan_q, dyn_word};
  end

  // write-back port, sampled like the back-end write port
  assign wb_next = (dyn_job_q == DynIdle) ? '0 : dyn_word + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_seen_q <= 1'b0;
    end else begin
      wb_seen_q <= wb_valid_i && !wb_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_head_q <= '{chan: wb_i.chan, gen: wb_i.gen, dumped: wb_i.dumped};
    wb_word_q <= wb_i.dyn[32'(wb_next)*CtxWordW+:CtxWordW];
  end

  // registered from the next beat, so the ready keeps its cycle
  logic wb_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_ready_q <= 1'b0;
    end else begin
      wb_ready_q <= (dyn_job_q == DynWriteBack) && !dyn_last && (32'(dyn_beat_q) + 1 == DynWords - 1);
    end
  end

  assign wb_ready_o = wb_ready_q;
  assign wb_busy_o = (dyn_job_q == DynWriteBack);

  // completed transfers for the channel table
  assign wb_done_o = (dyn_job_q == DynWriteBack) && dyn_last;
  assign wb_chan_o = dyn_chan_q;
  assign wb_current_o = !dyn_drop_q;
  assign wb_dumped_o = wb_head_q.dumped;
  assign ctl_wr_done_o = (ctl_job_q == CtlBackWrite) && ctl_last && !ctl_drop_q;
  assign ctl_wr_chan_o = ctl_chan_q;
  assign ctl_wr_mode_o = wr_head_q.mode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dyn_job_q <= DynIdle;
      dyn_beat_q <= '0;
      dyn_chan_q <= '0;
      dyn_drop_q <= 1'b0;
      pf_dyn_done_q <= 1'b0;
      inst_dyn_done_q <= 1'b0;
    end else begin
      if (dyn_job_q == DynIdle) begin
        dyn_job_q  <= dyn_grant;
        dyn_beat_q <= '0;
        case (dyn_grant)
          DynInstall: dyn_chan_q <= inst_chan_i;
          DynPrefetch: dyn_chan_q <= pf_chan_i;
          DynWriteBack: begin
            dyn_chan_q <= wb_head_q.chan;
            dyn_drop_q <= (wb_head_q.gen != chan_gen_i[wb_head_q.chan]);
          end
          DynIdle: ;
          default: ;
        endcase
      end else if (dyn_last) begin
        dyn_job_q <= DynIdle;
      end else begin
        dyn_beat_q <= dyn_beat_q + 1'b1;
      end

      if (pf_done_o) begin
        pf_dyn_done_q <= 1'b0;
      end else if (dyn_job_q == DynPrefetch && dyn_last) begin
        pf_dyn_done_q <= 1'b1;
      end

      if (inst_done_o) begin
        inst_dyn_done_q <= 1'b0;
      end else if (dyn_job_q == DynInstall && dyn_last) begin
        inst_dyn_done_q <= 1'b1;
      end
    end
  end

  // words land one cycle after their read
  logic [1:0] dyn_landing;

  assign dyn_landing = dyn_word - 1'b1;

  always_ff @(posedge clk_i) begin
    if (dyn_job_q == DynPrefetch && dyn_beat_q != '0) begin
      pf_dyn_q[32'(dyn_landing)*CtxWordW+:CtxWordW] <= dyn_rdata;
    end
  end

  hwk_ram_sp #(
      .Depth(NumChannels * DynWords),
      .Width(CtxWordW)
  ) u_dyn_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (dyn_en),
      .we_i   (dyn_we),
      .addr_i (dyn_addr),
      .wdata_i(dyn_wdata),
      .rdata_o(dyn_rdata)
  );

  assign pf_ctl_o = pf_ctl_q;
  assign pf_dyn_o = pf_dyn_q;

  `HWK_ASSERT(wr_ready_mirror_a, ctl_wr_ready_o == ((ctl_job_q == CtlBackWrite) && ctl_last),
              clk_i, rst_ni)
  `HWK_ASSERT(wb_ready_mirror_a, wb_ready_o == ((dyn_job_q == DynWriteBack) && dyn_last), clk_i,
              rst_ni)
  `HWK_ASSERT(wb_chan_range_a, wb_valid_i |-> (32'(wb_i.chan) < NumChannels), clk_i, rst_ni)
  `HWK_ASSERT(wr_chan_range_a, ctl_wr_valid_i |-> (32'(ctl_wr_i.chan) < NumChannels), clk_i, rst_ni)
  `HWK_ASSERT(rd_chan_range_a, ctl_rd_valid_i |-> (32'(ctl_rd_chan_i) < NumChannels), clk_i, rst_ni)
  `HWK_ASSERT(wb_hold_a, wb_valid_i && !wb_ready_o |=> wb_valid_i && $stable(wb_i), clk_i, rst_ni)
  `HWK_ASSERT(wr_hold_a, ctl_wr_valid_i && !ctl_wr_ready_o |=> ctl_wr_valid_i && $stable(ctl_wr_i),
              clk_i, rst_ni)
  `HWK_ASSERT(rd_hold_a, ctl_rd_valid_i && !ctl_rd_ready_o |=> ctl_rd_valid_i && $stable
                         (ctl_rd_chan_i), clk_i, rst_ni)
  `HWK_ASSERT(rd_free_a, ctl_rd_ready_o |-> !rd_pending_q, clk_i, rst_ni)
  `HWK_ASSERT(pf_hold_a, pf_req_i && !pf_done_o |=> pf_req_i && $stable(pf_chan_i), clk_i, rst_ni)
  `HWK_ASSERT(inst_hold_a, inst_req_i && !inst_done_o |=> inst_req_i && $stable(inst_chan_i),
              clk_i, rst_ni)
  // sampled headers and words against the held ports
  logic      wb_head_held;
  logic      wr_head_held;
  ctx_word_t wb_port_word;
  ctx_word_t wr_port_word;

  assign wb_head_held = (wb_i.chan == wb_head_q.chan) && (wb_i.gen == wb_head_q.gen) &&
      (wb_i.dumped == wb_head_q.dumped);
  assign wr_head_held = (ctl_wr_i.chan == wr_head_q.chan) && (ctl_wr_i.gen == wr_head_q.gen);
  assign wb_port_word = wb_i.dyn[32'(dyn_word)*CtxWordW+:CtxWordW];
  assign wr_port_word = ctl_wr_i.ctl[32'(ctl_beat_q[0])*CtxWordW+:CtxWordW];

  `HWK_ASSERT(wb_seen_held_a, wb_seen_q |-> wb_valid_i && wb_head_held, clk_i, rst_ni)
  `HWK_ASSERT(wr_seen_held_a, wr_seen_q |-> ctl_wr_valid_i && wr_head_held, clk_i, rst_ni)
  `HWK_ASSERT(wb_word_a, (dyn_job_q == DynWriteBack) && dyn_en |-> dyn_wdata == wb_port_word,
              clk_i, rst_ni)
  `HWK_ASSERT(wr_word_a, (ctl_job_q == CtlBackWrite) && ctl_en |-> ctl_wdata == wr_port_word,
              clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(ready_known_a, {wb_ready_o, ctl_wr_ready_o, ctl_rd_ready_o, ctl_rd_rsp_valid_o
                    }, clk_i, rst_ni)

  // context writes only under the generation in force
  `HWK_ASSERT(wb_gen_in_force_a,
              (dyn_job_q == DynWriteBack) && dyn_en |-> wb_i.gen == chan_gen_i[dyn_chan_q], clk_i,
              rst_ni)
  `HWK_ASSERT(ctl_gen_in_force_a,
              (ctl_job_q == CtlBackWrite) && ctl_en |-> ctl_wr_i.gen == chan_gen_i[ctl_chan_q],
              clk_i, rst_ni)

endmodule
