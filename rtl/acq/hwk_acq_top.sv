`include "hwk_assert.svh"

module hwk_acq_top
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
    input  logic                snap_data_valid_i,
    input  snap_word_t          snap_rd_data_i,
    output fft_sched_t          fft_sched_fwd_o,
    output fft_sched_t          fft_sched_inv_o,
    output logic                fft_in_valid_o,
    output fft_meta_t           fft_in_meta_o,
    output fft_word_t           fft_in_data_o,
    input  logic                fft_out_valid_i,
    input  logic                fft_out_first_i,
    input  fft_meta_t           fft_out_meta_i,
    input  fft_exp_t            fft_out_exp_i,
    input  logic                fft_out_sat_i,
    input  fft_word_t           fft_out_data_i,
    output logic                rec_valid_o,
    output record_t             rec_o,
    output logic                irq_done_o,
    input  logic                latch_valid_i,
    input  latch_t              latch_i,
    input  logic                snap_release_i,
    input  lfsr_state_t         lfsr_poly_i,
    input  carr_rate_t          l1_if_rate_i,
    input  logic                fields_valid_i,
    input  epoch_fields_t       fields_i
);

  acq_request_t req;
  carr_rate_t first_rate;

  // forward frames, records and registers
  logic prod_valid;
  fft_meta_t prod_meta;
  fft_word_t prod_data;
  logic inv_done;
  prn_t done_prn;
  prod_flags_t prod_flags;
  logic prn_done;
  bin_result_t best;
  carr_rate_t best_rate;
  exp_sum_t reference;
  logic acc_sat;
  logic inv_fft_sat;

  hwk_acq_feed u_feed (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (reg_rsp_o),
      .snap_reg_req_o   (snap_reg_req_o),
      .snap_reg_rsp_i   (snap_reg_rsp_i),
      .snap_status_i    (snap_status_i),
      .search_busy_o    (search_busy_o),
      .snap_rd_valid_o  (snap_rd_valid_o),
      .snap_rd_req_o    (snap_rd_req_o),
      .snap_data_valid_i(snap_data_valid_i),
      .snap_rd_data_i   (snap_rd_data_i),
      .fft_sched_fwd_o  (fft_sched_fwd_o),
      .fft_sched_inv_o  (fft_sched_inv_o),
      .fft_in_valid_o   (fft_in_valid_o),
      .fft_in_meta_o    (fft_in_meta_o),
      .fft_in_data_o    (fft_in_data_o),
      .rec_valid_o      (rec_valid_o),
      .rec_o            (rec_o),
      .irq_done_o       (irq_done_o),
      .latch_valid_i    (latch_valid_i),
      .latch_i          (latch_i),
      .snap_release_i   (snap_release_i),
      .lfsr_poly_i      (lfsr_poly_i),
      .l1_if_rate_i     (l1_if_rate_i),
      .fields_valid_i   (fields_valid_i),
      .fields_i         (fields_i),
      .req_o            (req),
      .first_rate_o     (first_rate),
      .prod_valid_i     (prod_valid),
      .prod_meta_i      (prod_meta),
      .prod_data_i      (prod_data),
      .inv_done_i       (inv_done),
      .done_prn_i       (done_prn),
      .prod_flags_i     (prod_flags),
      .prn_done_i       (prn_done),
      .best_i           (best),
      .best_rate_i      (best_rate),
      .reference_i      (reference),
      .acc_sat_i        (acc_sat),
      .inv_fft_sat_i    (inv_fft_sat)
  );

  // code spectrum and inverse frames
  hwk_acq_prod u_prod (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .prod_shift_i(req.prod_shift),
      .bin_count_i (req.bin_count),
      .fft_valid_i (fft_out_valid_i),
      .fft_first_i (fft_out_first_i),
      .fft_meta_i  (fft_out_meta_i),
      .fft_exp_i   (fft_out_exp_i),
      .fft_sat_i   (fft_out_sat_i),
      .fft_data_i  (fft_out_data_i),
      .out_valid_o (prod_valid),
      .out_meta_o  (prod_meta),
      .out_data_o  (prod_data),
      .inv_done_o  (inv_done),
      .prn_o       (done_prn),
      .flags_o     (prod_flags)
  );

  // power, accumulation and peak search
  hwk_acq_search u_search (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bin_count_i (req.bin_count),
      .first_rate_i(first_rate),
      .step_i      (req.step),
      .cm_i        (req.code_cm),
      .cm_width_i  (req.cm_width),
      .fft_valid_i (fft_out_valid_i),
      .fft_first_i (fft_out_first_i),
      .fft_meta_i  (fft_out_meta_i),
      .fft_exp_i   (fft_out_exp_i),
      .fft_sat_i   (fft_out_sat_i),
      .fft_data_i  (fft_out_data_i),
      .done_o      (prn_done),
      .best_o      (best),
      .best_rate_o (best_rate),
      .reference_o (reference),
      .acc_sat_o   (acc_sat),
      .fft_sat_o   (inv_fft_sat)
  );

  `HWK_ASSERT_KNOWN(fft_valid_known_a, fft_in_valid_o, clk_i, rst_ni)

endmodule
