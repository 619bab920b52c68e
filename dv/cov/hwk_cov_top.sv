module hwk_cov_top (
    input logic clk_core_i,
    input logic rst_core_ni,
    input logic clk_sample_i,
    input logic rst_sample_ni,
    input logic host_valid_i,
    input logic dma_valid_i
);

  logic core_rst_q;
  logic host_q;
  logic dma_q;
  logic sample_rst_q;

  always_ff @(posedge clk_core_i) begin
    core_rst_q <= rst_core_ni;
    host_q     <= host_valid_i;
    dma_q      <= dma_valid_i;
  end

  always_ff @(posedge clk_sample_i) sample_rst_q <= rst_sample_ni;

  core_reset_in_host_access: cover property (@(posedge clk_core_i) core_rst_q && !rst_core_ni &&
      rst_sample_ni && host_q);
  core_reset_in_dma_burst: cover property (@(posedge clk_core_i) core_rst_q && !rst_core_ni &&
      rst_sample_ni && dma_q);
  sample_reset_alone: cover property (@(posedge clk_sample_i) sample_rst_q && !rst_sample_ni &&
      rst_core_ni);

endmodule

bind hwk_top hwk_cov_top u_cov_top (
    .clk_core_i   (clk_core_i),
    .rst_core_ni  (rst_core_ni),
    .clk_sample_i (clk_sample_i),
    .rst_sample_ni(rst_sample_ni),
    .host_valid_i (s_axil_awvalid_i || s_axil_wvalid_i || s_axil_arvalid_i),
    .dma_valid_i  (m_axi_awvalid_o || m_axi_wvalid_o)
);
