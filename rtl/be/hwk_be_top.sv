module hwk_be_top
  import hwk_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  input  carr_rate_t    l1_if_rate_i,
  input  logic          be_valid_i,
  output logic          be_ready_o,
  input  be_entry_t     be_entry_i,
  input  acc_t          be_acc_i,
  output logic          ctl_rd_valid_o,
  input  logic          ctl_rd_ready_i,
  output channel_t      ctl_rd_chan_o,
  input  logic          ctl_rd_rsp_valid_i,
  input  ctl_ctx_t      ctl_rd_rsp_i,
  output logic          ctl_wr_valid_o,
  input  logic          ctl_wr_ready_i,
  output ctl_write_t    ctl_wr_o,
  output logic          release_valid_o,
  output channel_t      release_chan_o,
  output logic          be_idle_o,
  input  logic          install_valid_i,
  output logic          install_ready_o,
  input  install_t      install_i,
  output logic          fields_valid_o,
  output epoch_fields_t fields_o,
  output logic          marker_valid_o,
  output block_t        marker_block_o,
  output logic          irq_slip_o,
  input  reg_req_t      reg_req_i,
  output reg_rsp_t      reg_rsp_o
);

endmodule
