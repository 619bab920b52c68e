module hwk_cov_dma_ring
  import hwk_pkg::*;
(
    input logic clk_i,
    input logic rec_valid_i,
    input logic ring_full_i,
    input logic fifo_full_i,
    input logic running_i,
    input logic b_fail_i,
    input logic resume_i
);

  record_on_full_ring: cover property (@(posedge clk_i) rec_valid_i && running_i && ring_full_i);
  record_on_full_fifo: cover property (@(posedge clk_i) rec_valid_i && running_i && fifo_full_i);
  record_while_stopped: cover property (@(posedge clk_i) rec_valid_i && !running_i);
  burst_error: cover property (@(posedge clk_i) b_fail_i);
  resume_after_stop: cover property (@(posedge clk_i) resume_i);

endmodule

module hwk_cov_dma
  import hwk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       aw_valid_i,
    input logic       w_valid_i,
    input logic       b_valid_i,
    input logic [1:0] b_resp_i,
    input logic       meas_drop_i,
    input logic       acq_drop_i,
    input logic       meas_err_i,
    input logic       acq_err_i
);

  logic traffic_q;
  logic rst_q;

  // free-running, so a reset edge can be judged against the cycle before it
  always_ff @(posedge clk_i) begin
    traffic_q <= aw_valid_i || w_valid_i || b_valid_i;
    rst_q     <= rst_ni;
  end

  meas_drop: cover property (@(posedge clk_i) meas_drop_i);
  acq_drop: cover property (@(posedge clk_i) acq_drop_i);
  meas_error_stop: cover property (@(posedge clk_i) meas_err_i);
  acq_error_stop: cover property (@(posedge clk_i) acq_err_i);
  bresp_slverr: cover property (@(posedge clk_i) b_valid_i && (b_resp_i == 2'b10));
  bresp_decerr: cover property (@(posedge clk_i) b_valid_i && (b_resp_i == 2'b11));
  reset_in_traffic: cover property (@(posedge clk_i) rst_q && !rst_ni && traffic_q);

endmodule

bind hwk_dma_ring hwk_cov_dma_ring u_cov_dma_ring (
    .clk_i      (clk_i),
    .rec_valid_i(rec_valid_i),
    .ring_full_i(ring_full),
    .fifo_full_i(fifo_full),
    .running_i  (running),
    .b_fail_i   (b_fail),
    .resume_i   (resume)
);

bind hwk_dma_top hwk_cov_dma u_cov_dma (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .aw_valid_i (m_axi_awvalid_o),
    .w_valid_i  (m_axi_wvalid_o),
    .b_valid_i  (m_axi_bvalid_i),
    .b_resp_i   (m_axi_bresp_i),
    .meas_drop_i(irq_meas_drop_o),
    .acq_drop_i (irq_acq_drop_o),
    .meas_err_i (irq_meas_err_o),
    .acq_err_i  (irq_acq_err_o)
);
