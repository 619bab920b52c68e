module hwk_dma_top
  import hwk_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        meas_rec_valid_i,
  input  record_t     meas_rec_i,
  input  logic        acq_rec_valid_i,
  input  record_t     acq_rec_i,
  output logic [3:0]  m_axi_awid_o,
  output logic [39:0] m_axi_awaddr_o,
  output logic [7:0]  m_axi_awlen_o,
  output logic [2:0]  m_axi_awsize_o,
  output logic [1:0]  m_axi_awburst_o,
  output logic [3:0]  m_axi_awcache_o,
  output logic [2:0]  m_axi_awprot_o,
  output logic        m_axi_awvalid_o,
  input  logic        m_axi_awready_i,
  output logic [63:0] m_axi_wdata_o,
  output logic [7:0]  m_axi_wstrb_o,
  output logic        m_axi_wlast_o,
  output logic        m_axi_wvalid_o,
  input  logic        m_axi_wready_i,
  input  logic [3:0]  m_axi_bid_i,
  input  logic [1:0]  m_axi_bresp_i,
  input  logic        m_axi_bvalid_i,
  output logic        m_axi_bready_o,
  output logic        irq_meas_drop_o,
  output logic        irq_acq_drop_o,
  output logic        irq_meas_err_o,
  output logic        irq_acq_err_o,
  input  reg_req_t    reg_req_i,
  output reg_rsp_t    reg_rsp_o
);

endmodule
