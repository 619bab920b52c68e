module hwk_cov_sp
  import hwk_pkg::*;
(
    input logic clk_core_i,
    input logic rst_core_ni,
    input logic clk_sample_i,
    input logic rst_sample_ni,
    input logic stream_valid_i,
    input logic ring_req_valid_i,
    input logic overflow_i,
    input logic sample_loss_i
);

  logic core_rst_q;
  logic core_traffic_q;
  logic sample_rst_q;

  // free-running, so a reset edge can be judged against the cycle before it
  always_ff @(posedge clk_core_i) begin
    core_rst_q     <= rst_core_ni;
    core_traffic_q <= stream_valid_i || ring_req_valid_i;
  end

  always_ff @(posedge clk_sample_i) sample_rst_q <= rst_sample_ni;

  core_reset_alone: cover property (@(posedge clk_core_i) core_rst_q && !rst_core_ni &&
      rst_sample_ni && core_traffic_q);
  sample_reset_alone: cover property (@(posedge clk_sample_i) sample_rst_q && !rst_sample_ni &&
      rst_core_ni);
  fifo_overflow: cover property (@(posedge clk_core_i) overflow_i);
  sample_loss: cover property (@(posedge clk_core_i) sample_loss_i);

endmodule

bind hwk_sp_top hwk_cov_sp u_cov_sp (
    .clk_core_i      (clk_core_i),
    .rst_core_ni     (rst_core_ni),
    .clk_sample_i    (clk_sample_i),
    .rst_sample_ni   (rst_sample_ni),
    .stream_valid_i  (stream_valid_o),
    .ring_req_valid_i(ring_req_valid_i),
    .overflow_i      (irq_fifo_overflow_o),
    .sample_loss_i   (irq_sample_loss_o)
);
