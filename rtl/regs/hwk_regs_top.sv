module hwk_regs_top
  import hwk_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic [15:0]   s_axil_awaddr_i,
  input  logic [2:0]    s_axil_awprot_i,
  input  logic          s_axil_awvalid_i,
  output logic          s_axil_awready_o,
  input  logic [31:0]   s_axil_wdata_i,
  input  logic [3:0]    s_axil_wstrb_i,
  input  logic          s_axil_wvalid_i,
  output logic          s_axil_wready_o,
  output logic [1:0]    s_axil_bresp_o,
  output logic          s_axil_bvalid_o,
  input  logic          s_axil_bready_i,
  input  logic [15:0]   s_axil_araddr_i,
  input  logic [2:0]    s_axil_arprot_i,
  input  logic          s_axil_arvalid_i,
  output logic          s_axil_arready_o,
  output logic [31:0]   s_axil_rdata_o,
  output logic [1:0]    s_axil_rresp_o,
  output logic          s_axil_rvalid_o,
  input  logic          s_axil_rready_i,
  output reg_req_t [NumRegTargets-1:0] target_req_o,
  input  reg_rsp_t [NumRegTargets-1:0] target_rsp_i,
  input  irq_vec_t      irq_events_i,
  output logic          irq_o,
  input  sample_index_t sample_index_i,
  input  block_t        round_i
);

endmodule
