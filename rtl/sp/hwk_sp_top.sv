module hwk_sp_top
  import hwk_pkg::*;
(
  input  logic          clk_sample_i,
  input  logic          rst_sample_ni,
  input  logic [3:0]    l1_i_i,
  input  logic [3:0]    l1_q_i,
  input  logic [3:0]    l2_i_i,
  input  logic [3:0]    l2_q_i,
  input  logic          clk_core_i,
  input  logic          rst_core_ni,
  output sample_index_t sample_index_o,
  input  logic          ring_req_valid_i,
  output logic          ring_req_ready_o,
  input  ring_req_t     ring_req_i,
  output logic          ring_valid_o,
  output sample_duo_t   ring_data_o,
  output logic          sample_loss_o,
  output logic          irq_sample_loss_o,
  output logic          irq_fifo_overflow_o,
  input  reg_req_t      reg_req_i,
  output reg_rsp_t      reg_rsp_o
);

endmodule
