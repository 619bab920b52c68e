`include "hwk_assert.svh"

module hwk_top
  import hwk_pkg::*;
(
    input  logic        clk_core_i,
    input  logic        rst_core_ni,
    input  logic        clk_sample_i,
    input  logic        rst_sample_ni,
    input  logic [ 3:0] l1_i_i,
    input  logic [ 3:0] l1_q_i,
    input  logic [ 3:0] l2_i_i,
    input  logic [ 3:0] l2_q_i,
    input  logic [15:0] s_axil_awaddr_i,
    input  logic [ 2:0] s_axil_awprot_i,
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    output logic [ 1:0] s_axil_bresp_o,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    input  logic [15:0] s_axil_araddr_i,
    input  logic [ 2:0] s_axil_arprot_i,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [ 3:0] m_axi_awid_o,
    output logic [39:0] m_axi_awaddr_o,
    output logic [ 7:0] m_axi_awlen_o,
    output logic [ 2:0] m_axi_awsize_o,
    output logic [ 1:0] m_axi_awburst_o,
    output logic [ 3:0] m_axi_awcache_o,
    output logic [ 2:0] m_axi_awprot_o,
    output logic        m_axi_awvalid_o,
    input  logic        m_axi_awready_i,
    output logic [63:0] m_axi_wdata_o,
    output logic [ 7:0] m_axi_wstrb_o,
    output logic        m_axi_wlast_o,
    output logic        m_axi_wvalid_o,
    input  logic        m_axi_wready_i,
    input  logic [ 3:0] m_axi_bid_i,
    input  logic [ 1:0] m_axi_bresp_i,
    input  logic        m_axi_bvalid_i,
    output logic        m_axi_bready_o,
    output logic        irq_o
);

  // core reset release
  logic rst_n;

  hwk_rst_sync u_core_rst_sync (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .rst_no(rst_n)
  );

  // register targets
  reg_req_t      [NumRegTargets-1:0] target_req;
  reg_rsp_t      [NumRegTargets-1:0] target_rsp;

  // sample port
  sample_index_t                     sample_index;
  logic                              stream_valid;
  band_pair_t                        stream;
  logic                              ring_req_valid;
  logic                              ring_req_ready;
  ring_req_t                         ring_req;
  logic                              ring_valid;
  sample_duo_t                       ring_data;
  logic                              sample_loss;
  logic                              irq_sample_loss;
  logic                              irq_fifo_overflow;

  hwk_sp_top u_sp (
      .clk_sample_i       (clk_sample_i),
      .rst_sample_ni      (rst_sample_ni),
      .l1_i_i             (l1_i_i),
      .l1_q_i             (l1_q_i),
      .l2_i_i             (l2_i_i),
      .l2_q_i             (l2_q_i),
      .clk_core_i         (clk_core_i),
      .rst_core_ni        (rst_n),
      .sample_index_o     (sample_index),
      .stream_valid_o     (stream_valid),
      .stream_o           (stream),
      .ring_req_valid_i   (ring_req_valid),
      .ring_req_ready_o   (ring_req_ready),
      .ring_req_i         (ring_req),
      .ring_valid_o       (ring_valid),
      .ring_data_o        (ring_data),
      .sample_loss_o      (sample_loss),
      .irq_sample_loss_o  (irq_sample_loss),
      .irq_fifo_overflow_o(irq_fifo_overflow),
      .reg_req_i          (target_req[RegSp]),
      .reg_rsp_o          (target_rsp[RegSp])
  );

  // scheduler and context store
  logic                            epoch_next_valid;
  sample_index_t                   epoch_next;
  logic                            epoch_take;
  logic                            snap_next_valid;
  sample_index_t                   snap_next;
  logic                            snap_take;
  logic                            visit_valid;
  logic                            visit_ready;
  visit_t                          visit;
  logic                            wb_valid;
  logic                            wb_ready;
  writeback_t                      wb;
  logic                            ctl_rd_valid;
  logic                            ctl_rd_ready;
  channel_t                        ctl_rd_chan;
  logic                            ctl_rd_rsp_valid;
  ctl_ctx_t                        ctl_rd_rsp;
  logic                            ctl_wr_valid;
  logic                            ctl_wr_ready;
  ctl_write_t                      ctl_wr;
  logic                            release_valid;
  channel_t                        release_chan;
  logic                            be_idle;
  logic                            install_done;
  logic                            install_valid;
  logic                            install_ready;
  install_t                        install;
  lfsr_state_t                     lfsr_poly;
  lfsr_state_t   [      LfsrW-1:0] jump_rows;
  carr_rate_t                      l1_if_rate;
  block_t                          round;
  chan_mode_e    [NumChannels-1:0] chan_mode;
  generation_t   [NumChannels-1:0] chan_gen;
  channel_mask_t                   overrun;
  logic                            irq_overrun;
  logic                            irq_commit_refused;


  hwk_sched_top u_sched (
      .clk_i               (clk_core_i),
      .rst_ni              (rst_n),
      .sample_index_i      (sample_index),
      .epoch_next_valid_i  (epoch_next_valid),
      .epoch_next_i        (epoch_next),
      .epoch_take_o        (epoch_take),
      .snap_next_valid_i   (snap_next_valid),
      .snap_next_i         (snap_next),
      .snap_take_o         (snap_take),
      .visit_valid_o       (visit_valid),
      .visit_ready_i       (visit_ready),
      .visit_o             (visit),
      .wb_valid_i          (wb_valid),
      .wb_ready_o          (wb_ready),
      .wb_i                (wb),
      .ctl_rd_valid_i      (ctl_rd_valid),
      .ctl_rd_ready_o      (ctl_rd_ready),
      .ctl_rd_chan_i       (ctl_rd_chan),
      .ctl_rd_rsp_valid_o  (ctl_rd_rsp_valid),
      .ctl_rd_rsp_o        (ctl_rd_rsp),
      .ctl_wr_valid_i      (ctl_wr_valid),
      .ctl_wr_ready_o      (ctl_wr_ready),
      .ctl_wr_i            (ctl_wr),
      .release_valid_i     (release_valid),
      .release_chan_i      (release_chan),
      .be_idle_i           (be_idle),
      .install_done_i      (install_done),
      .install_valid_o     (install_valid),
      .install_ready_i     (install_ready),
      .install_o           (install),
      .lfsr_poly_o         (lfsr_poly),
      .jump_rows_o         (jump_rows),
      .l1_if_rate_o        (l1_if_rate),
      .round_o             (round),
      .chan_mode_o         (chan_mode),
      .chan_gen_o          (chan_gen),
      .overrun_o           (overrun),
      .irq_overrun_o       (irq_overrun),
      .irq_commit_refused_o(irq_commit_refused),
      .reg_req_i           (target_req[RegSched]),
      .reg_rsp_o           (target_rsp[RegSched])
  );

  // correlator engine
  logic      be_valid;
  logic      be_ready;
  be_entry_t be_entry;
  acc_t      be_acc;
  logic      latch_valid;
  latch_t    latch;

  hwk_corr_top u_corr (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_n),
      .lfsr_poly_i     (lfsr_poly),
      .jump_row_i      (jump_rows),
      .visit_valid_i   (visit_valid),
      .visit_ready_o   (visit_ready),
      .visit_i         (visit),
      .ring_req_valid_o(ring_req_valid),
      .ring_req_ready_i(ring_req_ready),
      .ring_req_o      (ring_req),
      .ring_valid_i    (ring_valid),
      .ring_data_i     (ring_data),
      .wb_valid_o      (wb_valid),
      .wb_ready_i      (wb_ready),
      .wb_o            (wb),
      .be_valid_o      (be_valid),
      .be_ready_i      (be_ready),
      .be_entry_o      (be_entry),
      .be_acc_o        (be_acc),
      .latch_valid_o   (latch_valid),
      .latch_o         (latch)
  );

  // tracking back end
  logic          fields_valid;
  epoch_fields_t fields;
  logic          marker_valid;
  block_t        marker_block;
  logic          irq_slip;

  hwk_be_top u_be (
      .clk_i             (clk_core_i),
      .rst_ni            (rst_n),
      .l1_if_rate_i      (l1_if_rate),
      .jump_row_i        (jump_rows),
      .be_valid_i        (be_valid),
      .be_ready_o        (be_ready),
      .be_entry_i        (be_entry),
      .be_acc_i          (be_acc),
      .ctl_rd_valid_o    (ctl_rd_valid),
      .ctl_rd_ready_i    (ctl_rd_ready),
      .ctl_rd_chan_o     (ctl_rd_chan),
      .ctl_rd_rsp_valid_i(ctl_rd_rsp_valid),
      .ctl_rd_rsp_i      (ctl_rd_rsp),
      .ctl_wr_valid_o    (ctl_wr_valid),
      .ctl_wr_ready_i    (ctl_wr_ready),
      .ctl_wr_o          (ctl_wr),
      .release_valid_o   (release_valid),
      .release_chan_o    (release_chan),
      .be_idle_o         (be_idle),
      .install_done_o    (install_done),
      .install_valid_i   (install_valid),
      .install_ready_o   (install_ready),
      .install_i         (install),
      .fields_valid_o    (fields_valid),
      .fields_o          (fields),
      .marker_valid_o    (marker_valid),
      .marker_block_o    (marker_block),
      .irq_slip_o        (irq_slip),
      .reg_req_i         (target_req[RegBe]),
      .reg_rsp_o         (target_rsp[RegBe])
  );

  // measurement
  logic    meas_rec_valid;
  record_t meas_rec;
  logic    irq_epoch;

  hwk_meas_top u_meas (
      .clk_i             (clk_core_i),
      .rst_ni            (rst_n),
      .epoch_next_valid_o(epoch_next_valid),
      .epoch_next_o      (epoch_next),
      .epoch_take_i      (epoch_take),
      .round_i           (round),
      .latch_valid_i     (latch_valid),
      .latch_i           (latch),
      .fields_valid_i    (fields_valid),
      .fields_i          (fields),
      .marker_valid_i    (marker_valid),
      .marker_block_i    (marker_block),
      .chan_mode_i       (chan_mode),
      .chan_gen_i        (chan_gen),
      .overrun_i         (overrun),
      .sample_loss_i     (sample_loss),
      .rec_valid_o       (meas_rec_valid),
      .rec_o             (meas_rec),
      .irq_epoch_o       (irq_epoch),
      .reg_req_i         (target_req[RegMeas]),
      .reg_rsp_o         (target_rsp[RegMeas])
  );

  // dma writer
  logic    acq_rec_valid;
  record_t acq_rec;
  logic    irq_acq_done;
  logic irq_meas_drop;
  logic irq_acq_drop;
  logic irq_meas_err;
  logic irq_acq_err;

  hwk_dma_top u_dma (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_n),
      .meas_rec_valid_i(meas_rec_valid),
      .meas_rec_i      (meas_rec),
      .acq_rec_valid_i (acq_rec_valid),
      .acq_rec_i       (acq_rec),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (m_axi_bready_o),
      .irq_meas_drop_o (irq_meas_drop),
      .irq_acq_drop_o  (irq_acq_drop),
      .irq_meas_err_o  (irq_meas_err),
      .irq_acq_err_o   (irq_acq_err),
      .reg_req_i       (target_req[RegDma]),
      .reg_rsp_o       (target_rsp[RegDma])
  );

  // snapshot decimator
  logic         [1:0] search_busy;
  logic               snap_rd_valid;
  snap_rd_req_t       snap_rd_req;
  logic               snap_data_valid;
  snap_word_t         snap_rd_data;
  snap_status_t [1:0] snap_status;
  logic               snap_release;
  reg_req_t           snap_reg_req;
  reg_rsp_t           snap_reg_rsp;

  hwk_snap_top u_snap (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_n),
      .stream_valid_i   (stream_valid),
      .stream_i         (stream),
      .sample_index_i   (sample_index),
      .sample_loss_i    (sample_loss),
      .snap_next_valid_o(snap_next_valid),
      .snap_next_o      (snap_next),
      .snap_take_i      (snap_take),
      .search_busy_i    (search_busy),
      .rd_valid_i       (snap_rd_valid),
      .rd_req_i         (snap_rd_req),
      .rd_valid_o       (snap_data_valid),
      .rd_data_o        (snap_rd_data),
      .status_o         (snap_status),
      .release_o        (snap_release),
      .reg_req_i        (snap_reg_req),
      .reg_rsp_o        (snap_reg_rsp)
  );

  // fft engine
  fft_sched_t fft_sched_fwd;
  fft_sched_t fft_sched_inv;
  logic       fft_in_valid;
  fft_meta_t  fft_in_meta;
  fft_word_t  fft_in_data;
  logic       fft_out_valid;
  logic       fft_out_first;
  fft_meta_t  fft_out_meta;
  fft_exp_t   fft_out_exp;
  logic       fft_out_sat;
  fft_word_t  fft_out_data;

  hwk_fft_top u_fft (
      .clk_i      (clk_core_i),
      .rst_ni     (rst_n),
      .sched_fwd_i(fft_sched_fwd),
      .sched_inv_i(fft_sched_inv),
      .in_valid_i (fft_in_valid),
      .in_meta_i  (fft_in_meta),
      .in_data_i  (fft_in_data),
      .out_valid_o(fft_out_valid),
      .out_first_o(fft_out_first),
      .out_meta_o (fft_out_meta),
      .out_exp_o  (fft_out_exp),
      .out_sat_o  (fft_out_sat),
      .out_data_o (fft_out_data)
  );

  // acquisition controller
  hwk_acq_top u_acq (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_n),
      .reg_req_i        (target_req[RegAcq]),
      .reg_rsp_o        (target_rsp[RegAcq]),
      .snap_reg_req_o   (snap_reg_req),
      .snap_reg_rsp_i   (snap_reg_rsp),
      .snap_status_i    (snap_status),
      .search_busy_o    (search_busy),
      .snap_rd_valid_o  (snap_rd_valid),
      .snap_rd_req_o    (snap_rd_req),
      .snap_data_valid_i(snap_data_valid),
      .snap_rd_data_i   (snap_rd_data),
      .fft_sched_fwd_o  (fft_sched_fwd),
      .fft_sched_inv_o  (fft_sched_inv),
      .fft_in_valid_o   (fft_in_valid),
      .fft_in_meta_o    (fft_in_meta),
      .fft_in_data_o    (fft_in_data),
      .fft_out_valid_i  (fft_out_valid),
      .fft_out_first_i  (fft_out_first),
      .fft_out_meta_i   (fft_out_meta),
      .fft_out_exp_i    (fft_out_exp),
      .fft_out_sat_i    (fft_out_sat),
      .fft_out_data_i   (fft_out_data),
      .rec_valid_o      (acq_rec_valid),
      .rec_o            (acq_rec),
      .irq_done_o       (irq_acq_done),
      .latch_valid_i    (latch_valid),
      .latch_i          (latch),
      .snap_release_i   (snap_release),
      .lfsr_poly_i      (lfsr_poly),
      .l1_if_rate_i     (l1_if_rate),
      .fields_valid_i   (fields_valid),
      .fields_i         (fields)
  );

  // interrupt causes
  irq_vec_t irq_events;

  always_comb begin
    irq_events = '0;
    irq_events[IrqOverrun] = irq_overrun;
    irq_events[IrqSampleLoss] = irq_sample_loss;
    irq_events[IrqFifoOverflow] = irq_fifo_overflow;
    irq_events[IrqCommitRefused] = irq_commit_refused;
    irq_events[IrqEpoch] = irq_epoch;
    irq_events[IrqMeasDrop] = irq_meas_drop;
    irq_events[IrqAcqDrop] = irq_acq_drop;
    irq_events[IrqMeasDmaErr] = irq_meas_err;
    irq_events[IrqAcqDmaErr] = irq_acq_err;
    irq_events[IrqAcqDone] = irq_acq_done;
    irq_events[IrqSlip] = irq_slip;
  end

  // register block
  hwk_regs_top u_regs (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .target_req_o    (target_req),
      .target_rsp_i    (target_rsp),
      .irq_events_i    (irq_events),
      .irq_o           (irq_o),
      .sample_index_i  (sample_index),
      .round_i         (round)
  );

endmodule
