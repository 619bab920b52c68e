`include "hwk_assert.svh"

module hwk_meas_top
  import hwk_pkg::*;
  import hwk_meas_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    output logic                            epoch_next_valid_o,
    output sample_index_t                   epoch_next_o,
    input  logic                            epoch_take_i,
    input  block_t                          round_i,
    input  logic                            latch_valid_i,
    input  latch_t                          latch_i,
    input  logic                            fields_valid_i,
    input  epoch_fields_t                   fields_i,
    input  logic                            marker_valid_i,
    input  block_t                          marker_block_i,
    input  chan_mode_e    [NumChannels-1:0] chan_mode_i,
    input  generation_t   [NumChannels-1:0] chan_gen_i,
    input  channel_mask_t                   overrun_i,
    input  logic                            sample_loss_i,
    output logic                            rec_valid_o,
    output record_t                         rec_o,
    output logic                            irq_epoch_o,
    input  reg_req_t                        reg_req_i,
    output reg_rsp_t                        reg_rsp_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned ViewDepth = 2 * NumChannels;
  localparam int unsigned ViewAddrW = $clog2(ViewDepth);
  localparam int unsigned LatchAddrW = $clog2(NumChannels);
  localparam int unsigned WordSelW = $clog2(WordsPerRecord);
  localparam int unsigned LastChannel = NumChannels - 1;

  // register decode
  reg_req_t                    req_q;
  logic                        epoch_req;
  logic                        epoch_rsp_valid;
  logic                        epoch_rsp_error;
  logic         [        31:0] epoch_rsp_rdata;
  logic                        view_hit;
  logic         [RegAddrW-1:0] view_offset;
  logic                        full_word;
  logic                        local_rsp_valid_q;
  logic                        local_rsp_error_q;
  logic         [        31:0] local_rsp_rdata_q;
  logic                        view_rd_pending_q;
  channel_t                    view_rd_chan_q;
  logic         [WordSelW-1:0] view_rd_word_q;
  logic                        view_rd_issued_q;
  logic         [WordSelW-1:0] view_rd_word_issued_q;
  logic                        view_rd_loaded_q;
  epoch_count_t                epoch_count_q;
  epoch_count_t                view_seq_q;
  logic                        epoch_take;

  // The request is registered at the port and decoded one cycle later, which
  // the bus allows because the register block waits for every answer.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= reg_req_i;
    end
  end

  assign full_word = (req_q.addr[1:0] == 2'b00) && (!req_q.write || (req_q.wstrb == 4'hF));
  assign epoch_req = req_q.valid && full_word
                  && (req_q.addr >= EpochPeriodAddr) && (req_q.addr <= EpochCtrlAddr);
  assign view_hit = (req_q.addr >= ViewBaseAddr) && (req_q.addr <= ViewEndAddr);
  assign view_offset = req_q.addr - ViewBaseAddr;

  hwk_meas_epoch u_epoch (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .req_valid_i       (epoch_req),
      .req_write_i       (req_q.write),
      .req_addr_i        (req_q.addr),
      .req_wdata_i       (req_q.wdata),
      .rsp_valid_o       (epoch_rsp_valid),
      .rsp_error_o       (epoch_rsp_error),
      .rsp_rdata_o       (epoch_rsp_rdata),
      .round_i           (round_i),
      .epoch_take_i      (epoch_take_i),
      .epoch_next_valid_o(epoch_next_valid_o),
      .epoch_next_o      (epoch_next_o),
      .take_o            (epoch_take)
  );

  // set capture
  logic                            set_open_q;
  sample_index_t                   set_sample_q;
  chan_mode_e    [NumChannels-1:0] mode_snap_q;
  generation_t   [NumChannels-1:0] gen_snap_q;
  channel_mask_t                   latch_ok_q;
  channel_mask_t                   field_ok_q;

  // input stages
  logic                            latch_valid_q;
  latch_t                          latch_q;
  logic                            fields_valid_q;
  epoch_fields_t                   fields_q;
  logic                            marker_valid_q;
  logic                            latch_write;
  logic                            field_write;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      latch_valid_q  <= 1'b0;
      fields_valid_q <= 1'b0;
      marker_valid_q <= 1'b0;
    end else begin
      latch_valid_q  <= latch_valid_i;
      fields_valid_q <= fields_valid_i;
      marker_valid_q <= marker_valid_i;
    end
  end

  // payloads are used only in the cycle after their valid, so they load every cycle
  always_ff @(posedge clk_i) begin
    latch_q  <= latch_i;
    fields_q <= fields_i;
  end

  assign latch_write = latch_valid_q && set_open_q && (latch_q.kind == LatchEpoch)
                    && (32'(latch_q.chan) < NumChannels)
                    && (latch_q.gen == gen_snap_q[latch_q.chan])
                    && (latch_q.sample == set_sample_q);
  assign field_write = fields_valid_q && set_open_q && (32'(fields_q.chan) < NumChannels)
                    && (fields_q.gen == gen_snap_q[fields_q.chan]);

  // assembly control
  logic         asm_active_q;
  channel_t     asm_chan_q;
  epoch_count_t asm_number_q;
  logic         asm_issue;
  logic         stage1_valid_q;
  channel_t     stage1_chan_q;
  logic         stage2_valid_q;
  channel_t     stage2_chan_q;
  logic         stage2_record_q;
  rec_layout_t  stage2_rec_q;
  logic         view_bank_q;
  logic         view_loaded_q;
  logic         set_done;

  assign asm_issue = asm_active_q;
  assign set_done  = stage2_valid_q && (32'(stage2_chan_q) == LastChannel);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      set_open_q   <= 1'b0;
      set_sample_q <= '0;
      mode_snap_q  <= '{default: ModeOff};
      gen_snap_q   <= '0;
      latch_ok_q   <= '0;
      field_ok_q   <= '0;
      asm_active_q <= 1'b0;
      asm_chan_q   <= '0;
      asm_number_q <= '0;
    end else begin
      // The copies follow the channel state until the registered take
      // arrives, so they hold the state of the cycle of the take.
      if (!epoch_take && !set_open_q && !asm_active_q) begin
        mode_snap_q <= chan_mode_i;
        gen_snap_q  <= chan_gen_i;
      end

      if (epoch_take) begin
        set_open_q   <= 1'b1;
        set_sample_q <= epoch_next_o;
        latch_ok_q   <= '0;
        field_ok_q   <= '0;
      end else begin
        if (latch_write) begin
          latch_ok_q[latch_q.chan] <= 1'b1;
        end
        if (field_write) begin
          field_ok_q[fields_q.chan] <= 1'b1;
        end
        if (marker_valid_q && set_open_q) begin
          set_open_q   <= 1'b0;
          asm_active_q <= 1'b1;
          asm_chan_q   <= '0;
          asm_number_q <= epoch_count_q + 1'b1;
        end
      end

      if (asm_issue) begin
        asm_chan_q <= asm_chan_q + 1'b1;
        if (32'(asm_chan_q) == LastChannel) begin
          asm_active_q <= 1'b0;
        end
      end
    end
  end

  // latch buffer
  latch_entry_t                  latch_entry;
  latch_entry_t                  latch_rdata;
  logic         [LatchAddrW-1:0] latch_addr;

  assign latch_entry = '{nco: latch_q.nco, rates: latch_q.rates};
  assign latch_addr  = latch_write ? latch_q.chan : asm_chan_q;

  hwk_ram_sp #(
      .Depth(NumChannels),
      .Width($bits(latch_entry_t))
  ) u_latch_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .en_i   (latch_write || asm_issue),
      .we_i   (latch_write),
      .addr_i (latch_addr),
      .wdata_i(latch_entry),
      .rdata_o(latch_rdata)
  );

  // field store
  field_entry_t field_entry;
  field_entry_t field_rdata;

  assign field_entry = '{
          mode: fields_q.mode,
          prompt: fields_q.prompt,
          lock: fields_q.lock,
          cn0: fields_q.cn0,
          handover: fields_q.handover
      };

  hwk_ram_1r1w #(
      .Depth(NumChannels),
      .Width($bits(field_entry_t))
  ) u_field_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .re_i   (asm_issue),
      .raddr_i(asm_chan_q),
      .rdata_o(field_rdata),
      .we_i   (field_write),
      .waddr_i(fields_q.chan),
      .wdata_i(field_entry)
  );

  // record flags, registered at the port
  channel_mask_t overrun_q;
  logic          sample_loss_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      overrun_q     <= '0;
      sample_loss_q <= 1'b0;
    end else begin
      overrun_q     <= overrun_i;
      sample_loss_q <= sample_loss_i;
    end
  end

  // record build
  rec_layout_t stage1_rec;
  logic        stage1_valid_rec;
  logic        stage1_record;

  always_comb begin
    stage1_valid_rec = latch_ok_q[stage1_chan_q] && field_ok_q[stage1_chan_q];
    stage1_record = (mode_snap_q[stage1_chan_q] != ModeOff);

    stage1_rec = '0;
    stage1_rec.w0 = set_sample_q;
    if (stage1_valid_rec) begin
      stage1_rec.w1 = {latch_rdata.nco.carr_int, latch_rdata.nco.carr_frac};
      stage1_rec.w2 = rec_word2_t'{
          zero_63: 1'b0,
          aid_rem: latch_rdata.nco.aid_rem,
          zero_55: 1'b0,
          code_period: latch_rdata.nco.code_period,
          zero_47: 1'b0,
          code_chip: latch_rdata.nco.code_chip,
          code_frac: latch_rdata.nco.code_frac
      };
      stage1_rec.w3 = {latch_rdata.rates.code_rate, latch_rdata.rates.carr_rate};
      stage1_rec.w4 = {field_rdata.prompt.q, field_rdata.prompt.i};
      stage1_rec.w5 = rec_word5_t'{
          cn0: field_rdata.cn0,
          zero_45: '0,
          int_len: latch_rdata.rates.int_len,
          aid_en: latch_rdata.rates.aid_en,
          aid_r: latch_rdata.rates.aid_r,
          aid_q: latch_rdata.rates.aid_q
      };
      stage1_rec.w6.lock_state = field_rdata.lock.state;
      stage1_rec.w6.handover = field_rdata.handover;
      stage1_rec.w6.slip = field_rdata.lock.slip;
      stage1_rec.w6.bit_sync = field_rdata.lock.bit_sync;
      stage1_rec.w6.code_lock = field_rdata.lock.code_lock;
      stage1_rec.w6.phase_lock = field_rdata.lock.phase_lock;
      stage1_rec.w6.valid = 1'b1;
    end
    stage1_rec.w6.sample_loss = sample_loss_q;
    stage1_rec.w6.overrun = overrun_q[stage1_chan_q];
    stage1_rec.w6.gen = gen_snap_q[stage1_chan_q];
    stage1_rec.w6.mode = stage1_valid_rec ? field_rdata.mode : mode_snap_q[stage1_chan_q];
    stage1_rec.w6.chan = stage1_chan_q;
    stage1_rec.w7.number = asm_number_q;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q  <= 1'b0;
      stage1_chan_q   <= '0;
      stage2_valid_q  <= 1'b0;
      stage2_chan_q   <= '0;
      stage2_record_q <= 1'b0;
    end else begin
      stage1_valid_q  <= asm_issue;
      stage1_chan_q   <= asm_chan_q;
      stage2_valid_q  <= stage1_valid_q;
      stage2_chan_q   <= stage1_chan_q;
      stage2_record_q <= stage1_valid_q && stage1_record;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      stage2_rec_q <= stage1_record ? stage1_rec : '0;
    end
  end

  // a record stage is always a valid stage, so the record flag alone drives the port
  assign rec_valid_o = stage2_record_q;
  assign rec_o = record_t'(stage2_rec_q);

  // set completion
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      view_bank_q <= 1'b0;
      view_loaded_q <= 1'b0;
      epoch_count_q <= '0;
      view_seq_q <= '0;
      irq_epoch_o <= 1'b0;
    end else begin
      irq_epoch_o <= set_done;
      if (set_done) begin
        view_bank_q <= !view_bank_q;
        view_loaded_q <= 1'b1;
        epoch_count_q <= asm_number_q;
        view_seq_q <= asm_number_q;
      end
    end
  end

  // record view
  // the assembly writes the hidden bank while reads use the shown one
  logic                    view_rd_issue;
  logic    [ViewAddrW-1:0] view_addr;
  logic    [ViewAddrW-1:0] view_write_addr;
  logic    [ViewAddrW-1:0] view_read_addr;
  record_t                 view_rdata;

  assign view_rd_issue = view_rd_pending_q && !stage2_valid_q;
  assign view_write_addr = view_bank_q ? ViewAddrW'(stage2_chan_q)
                                       : ViewAddrW'(stage2_chan_q) + ViewAddrW'(NumChannels);
  assign view_read_addr = view_bank_q ? ViewAddrW'(view_rd_chan_q) + ViewAddrW'(NumChannels)
                                      : ViewAddrW'(view_rd_chan_q);
  assign view_addr = stage2_valid_q ? view_write_addr : view_read_addr;

  hwk_ram_sp #(
      .Depth(ViewDepth),
      .Width(RecordW)
  ) u_view_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .en_i   (stage2_valid_q || view_rd_issue),
      .we_i   (stage2_valid_q),
      .addr_i (view_addr),
      .wdata_i(record_t'(stage2_rec_q)),
      .rdata_o(view_rdata)
  );

  // local registers and view reads
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      local_rsp_valid_q <= 1'b0;
      local_rsp_error_q <= 1'b0;
      local_rsp_rdata_q <= '0;
      view_rd_pending_q <= 1'b0;
      view_rd_chan_q <= '0;
      view_rd_word_q <= '0;
      view_rd_issued_q <= 1'b0;
      view_rd_word_issued_q <= '0;
      view_rd_loaded_q <= 1'b0;
    end else begin
      local_rsp_valid_q <= 1'b0;
      local_rsp_error_q <= 1'b0;
      local_rsp_rdata_q <= '0;
      view_rd_issued_q  <= view_rd_issue;

      if (view_rd_issue) begin
        view_rd_pending_q <= 1'b0;
        view_rd_word_issued_q <= view_rd_word_q;
        view_rd_loaded_q <= view_loaded_q;
      end

      if (view_rd_issued_q) begin
        local_rsp_valid_q <= 1'b1;
        local_rsp_rdata_q <= view_rd_loaded_q ? view_rdata[{view_rd_word_issued_q, 5'b0}+:32] : '0;
      end

      if (req_q.valid && !epoch_req) begin
        if (full_word && view_hit && !req_q.write) begin
          view_rd_pending_q <= 1'b1;
          view_rd_chan_q <= channel_t'(view_offset >> 6);
          view_rd_word_q <= view_offset[WordSelW+1:2];
        end else begin
          local_rsp_valid_q <= 1'b1;
          local_rsp_error_q <= 1'b1;
          if (full_word && !req_q.write) begin
            if (req_q.addr == EpochCountAddr) begin
              local_rsp_error_q <= 1'b0;
              local_rsp_rdata_q <= epoch_count_q;
            end else if (req_q.addr == ViewSeqAddr) begin
              local_rsp_error_q <= 1'b0;
              local_rsp_rdata_q <= view_seq_q;
            end
          end
        end
      end
    end
  end

  // the merged answer is registered once more, which the bus allows
  reg_rsp_t rsp_d;
  reg_rsp_t rsp_q;

  always_comb begin
    rsp_d = '0;
    if (epoch_rsp_valid) begin
      rsp_d = '{ready: 1'b1, error: epoch_rsp_error, rdata: epoch_rsp_rdata};
    end else if (local_rsp_valid_q) begin
      rsp_d = '{ready: 1'b1, error: local_rsp_error_q, rdata: local_rsp_rdata_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_o = rsp_q;

  `HWK_ASSERT(one_response_a, !(epoch_rsp_valid && local_rsp_valid_q), clk_i, rst_ni)
  `HWK_ASSERT(record_in_valid_stage_a, stage2_record_q |-> stage2_valid_q, clk_i, rst_ni)
  `HWK_ASSERT(latch_port_free_a, !(latch_write && asm_issue), clk_i, rst_ni)
  `HWK_ASSERT(take_outside_assembly_a, epoch_take_i |-> !asm_active_q && !set_open_q, clk_i, rst_ni)
  `HWK_ASSERT(marker_matches_set_a, marker_valid_i |-> set_open_q && (marker_block_i == block_of(
                                    set_sample_q)), clk_i, rst_ni)
  logic latch_epoch_in;

  assign latch_epoch_in = latch_valid_i && (latch_i.kind == LatchEpoch);

  `HWK_ASSERT(latch_in_set_a, latch_epoch_in |-> set_open_q && (latch_i.sample == set_sample_q),
              clk_i, rst_ni)
  `HWK_ASSERT(fields_in_set_a, fields_valid_i |-> set_open_q, clk_i, rst_ni)
  `HWK_ASSERT(record_order_a, rec_valid_o && $past(rec_valid_o)
                              && !set_done |-> stage2_chan_q > $past(stage2_chan_q), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(rec_valid_known_a, rec_valid_o, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(rsp_ready_known_a, reg_rsp_o.ready, clk_i, rst_ni)

endmodule
