`include "hwk_assert.svh"

module hwk_acq_feed
  import hwk_pkg::*;
  import hwk_acq_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  reg_req_t            reg_req_i,
    output reg_rsp_t            reg_rsp_o,
    output reg_req_t            snap_reg_req_o,
    input  reg_rsp_t            snap_reg_rsp_i,
    input  snap_status_t  [1:0] snap_status_i,
    output logic          [1:0] search_busy_o,
    output logic                snap_rd_valid_o,
    output snap_rd_req_t        snap_rd_req_o,
    input  snap_word_t          snap_rd_data_i,
    output fft_sched_t          fft_sched_fwd_o,
    output fft_sched_t          fft_sched_inv_o,
    output logic                fft_in_valid_o,
    output fft_meta_t           fft_in_meta_o,
    output fft_word_t           fft_in_data_o,
    output logic                rec_valid_o,
    output record_t             rec_o,
    output logic                irq_done_o,
    input  logic                latch_valid_i,
    input  latch_t              latch_i,
    input  logic                snap_release_i,
    input  lfsr_state_t         lfsr_poly_i,
    input  carr_rate_t          l1_if_rate_i,
    input  logic                fields_valid_i,
    input  epoch_fields_t       fields_i,
    output acq_request_t        req_o,
    output carr_rate_t          first_rate_o,
    input  logic                prod_valid_i,
    input  fft_meta_t           prod_meta_i,
    input  fft_word_t           prod_data_i,
    input  logic                inv_done_i,
    input  prn_t                done_prn_i,
    input  prod_flags_t         prod_flags_i,
    input  logic                prn_done_i,
    input  bin_result_t         best_i,
    input  carr_rate_t          best_rate_i,
    input  exp_sum_t            reference_i,
    input  logic                acc_sat_i,
    input  logic                inv_fft_sat_i
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // registers
  logic [1:0] snap_ready;
  logic busy;
  prn_t prn;
  logic done;
  logic start;
  acq_request_t req;
  reg_rsp_t reg_rsp;
  reg_req_t snap_reg_req;
  logic busy_next;
  logic [31:0] count;

  for (genvar b = 0; b < 2; b++) begin : g_snap_ready
    assign snap_ready[b] = snap_status_i[b].valid && !snap_status_i[b].capturing
                        && !snap_status_i[b].invalid;
  end

  // snapshot latch store
  logic [NumL1Channels-1:0] latch_held;
  logic latch_rd_valid;
  channel_t latch_rd_chan;
  logic latch_rd_done;
  latch_t latch_rd_data;

  logic cm_rd_valid;
  channel_t cm_rd_chan;
  logic cm_rd_done;

  hwk_acq_latch u_latch (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .latch_valid_i(latch_valid_i),
      .latch_i      (latch_i),
      .release_i    (snap_release_i),
      .capturing_i  (snap_status_i[BandL1].capturing),
      .start_i      (snap_status_i[BandL1].start),
      .rd_valid_i   (latch_rd_valid),
      .rd_chan_i    (latch_rd_chan),
      .rd_done_o    (latch_rd_done),
      .rd_data_o    (latch_rd_data),
      .cm_rd_valid_i(cm_rd_valid),
      .cm_rd_chan_i (cm_rd_chan),
      .cm_rd_done_o (cm_rd_done),
      .held_o       (latch_held)
  );

  // flags of the newest epoch fields of every l1 channel
  l1_flags_t [NumL1Channels-1:0] l1_flags_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      l1_flags_q <= '0;
    end else if (fields_valid_i && 32'(fields_i.chan) < NumL1Channels) begin
      l1_flags_q[fields_i.chan[$clog2(
          NumL1Channels
      )-1:0]] <=
      '{
          seen: 1'b1,
          gen: fields_i.gen,
          phase_lock: fields_i.lock.phase_lock,
          bit_sync: fields_i.lock.bit_sync
      };
    end
  end

  hwk_acq_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp),
      .snap_reg_req_o  (snap_reg_req),
      .snap_reg_rsp_i  (snap_reg_rsp_i),
      .snap_ready_i    (snap_ready),
      .busy_i          (busy),
      .prn_i           (prn),
      .done_i          (done),
      .rec_valid_i     (rec_valid_o),
      .rec_i           (rec_o),
      .latch_held_i    (latch_held),
      .latch_rd_valid_o(latch_rd_valid),
      .latch_rd_chan_o (latch_rd_chan),
      .latch_rd_done_i (latch_rd_done),
      .latch_rd_data_i (latch_rd_data),
      .start_o         (start),
      .req_o           (req),
      .count_o         (count)
  );

  // cm window and doppler centre
  logic setup_done;
  cm_window_t window;

  hwk_acq_cm_setup u_cm_setup (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_i         (start && req.code_cm),
      .req_i           (req),
      .l1_if_rate_i    (l1_if_rate_i),
      .flags_i         (l1_flags_q),
      .latch_held_i    (latch_held),
      .latch_rd_valid_o(cm_rd_valid),
      .latch_rd_chan_o (cm_rd_chan),
      .latch_rd_done_i (cm_rd_done),
      .latch_rd_data_i (latch_rd_data),
      .done_o          (setup_done),
      .window_o        (window)
  );

  // sequencing and frame issue
  carr_rate_t first_rate;
  logic error_record;
  logic issue_valid;
  fft_meta_t issue_meta;
  logic issue_code;
  logic [FftLanes-1:0] issue_chips;
  logic [FftLanes-1:0] issue_zero;
  phase_frac_t [FftLanes-1:0] issue_phase;

  hwk_acq_ctrl u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (start),
      .req_i          (req),
      .poly_i         (lfsr_poly_i),
      .setup_done_i   (setup_done),
      .window_i       (window),
      .busy_o         (busy),
      .busy_next_o    (busy_next),
      .prn_o          (prn),
      .first_rate_o   (first_rate),
      .done_o         (done),
      .error_record_o (error_record),
      .snap_rd_valid_o(snap_rd_valid_o),
      .snap_rd_req_o  (snap_rd_req_o),
      .issue_valid_o  (issue_valid),
      .issue_meta_o   (issue_meta),
      .issue_code_o   (issue_code),
      .issue_chips_o  (issue_chips),
      .issue_zero_o   (issue_zero),
      .issue_phase_o  (issue_phase),
      .inv_done_i     (inv_done_i),
      .rec_valid_i    (rec_valid_o)
  );

  // forward frames
  logic wipe_valid;
  fft_meta_t wipe_meta;
  fft_word_t wipe_data;

  hwk_acq_wipe u_wipe (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .in_valid_i  (issue_valid),
      .in_meta_i   (issue_meta),
      .in_code_i   (issue_code),
      .in_chips_i  (issue_chips),
      .in_zero_i   (issue_zero),
      .in_phase_i  (issue_phase),
      .in_samples_i(snap_rd_data_i),
      .out_valid_o (wipe_valid),
      .out_meta_o  (wipe_meta),
      .out_data_o  (wipe_data)
  );

  // fft input, registered after the choice of source
  assign fft_sched_fwd_o = req.sched_fwd;
  assign fft_sched_inv_o = req.sched_inv;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fft_in_valid_o <= 1'b0;
      fft_in_meta_o  <= '0;
      fft_in_data_o  <= '0;
    end else begin
      fft_in_valid_o <= wipe_valid || prod_valid_i;
      fft_in_meta_o  <= prod_valid_i ? prod_meta_i : wipe_meta;
      fft_in_data_o  <= prod_valid_i ? prod_data_i : wipe_data;
    end
  end

  // code position and chip of the peak, two stages behind the best bin
  cm_pos_t peak_pos_q;
  logic [CmPosW+9:0] peak_scaled_q;
  logic [1:0] done_q;
  logic [1:0] error_q;

  always_ff @(posedge clk_i) begin
    logic signed [CmPosW:0] position;
    position = $signed({1'b0, window.anchor}) - $signed((CmPosW + 1)'(best_i.lag));
    peak_pos_q <= cm_pos_t'(position[CmPosW] ? position + (CmPosW + 1)'(CmPositions) : position);
    peak_scaled_q <= {peak_pos_q, 10'd0} - (CmPosW + 10)'(peak_pos_q);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      done_q  <= '0;
      error_q <= '0;
    end else begin
      done_q  <= {done_q[0], prn_done_i};
      error_q <= {error_q[0], error_record};
    end
  end

  // record
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_o <= 1'b0;
      rec_o <= '0;
    end else begin
      rec_valid_o <= done_q[1] || error_q[1];
      if (done_q[1] || error_q[1]) begin
        record_t record;
        record = '0;
        record[31:0] = count + 1'b1;
        record[37:32] = error_q[1] ? prn : done_prn_i;
        record[40] = req.band;
        record[41] = req.code_cm;
        record[64+:64] = snap_status_i[req.band].start;
        record[320+:6] = req.bin_count;
        record[328+:5] = req.ms;
        if (req.code_cm) begin
          record[436] = req.cm_from_l1;
          record[440+:5] = req.cm_from_l1 ? 5'(req.cm_chan) : '0;
        end
        if (error_q[1]) begin
          record[48+:4] = window.status;
        end else begin
          record[48+:4] = StatusSearched;
          record[56] = acc_sat_i;
          record[57] = prod_flags_i.prod_sat;
          record[58] = prod_flags_i.fft_sat || inv_fft_sat_i;
          record[128+:32] = best_i.peak;
          record[160+:32] = best_i.second;
          record[192+:32] = best_i.noise;
          record[224+:11] = best_i.lag;
          record[240+:6] = best_i.bin;
          record[256+:32] = best_rate_i;
          record[288+:7] = reference_i;
          record[296+:5] = req.prod_shift;
          if (req.code_cm) begin
            record[384+:CmPosW] = peak_pos_q;
            record[400+:CmChipW] = peak_scaled_q[12+:CmChipW];
            record[416+:CmPosW] = window.start;
            record[432+:CmWidthW] = req.cm_width;
            record[448+:32] = window.centre;
          end
        end
        rec_o <= record;
      end
    end
  end

  // register bus in both directions, search flags and the done pulse leave from registers
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp_o <= '0;
      snap_reg_req_o <= '0;
      search_busy_o <= '0;
      irq_done_o <= 1'b0;
    end else begin
      reg_rsp_o <= reg_rsp;
      snap_reg_req_o <= snap_reg_req;
      for (int unsigned b = 0; b < 2; b++) begin
        search_busy_o[b] <= busy_next && (req.band == band_e'(b));
      end
      irq_done_o <= done;
    end
  end

  // request to the other parts
  // The request leaves through a copy one cycle behind the request registers, because those
  // also load the sequencer, the CM setup and the record, and that load took the output past
  // its budget. The request cannot be written while a search runs, so no search sees the lag.
  acq_request_t req_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= req;
    end
  end

  assign req_o = req_q;
  assign first_rate_o = first_rate;

  `HWK_ASSERT(req_copy_current_a, busy |-> req_o == req, clk_i, rst_ni)
  `HWK_ASSERT(one_fft_source_a, !(wipe_valid && prod_valid_i), clk_i, rst_ni)
  `HWK_ASSERT(record_while_busy_a, rec_valid_o |-> busy, clk_i, rst_ni)
  `HWK_ASSERT(one_record_source_a, !(prn_done_i && error_record), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(fft_valid_known_a, fft_in_valid_o, clk_i, rst_ni)

endmodule
