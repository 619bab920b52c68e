module hwk_corr_top
  import hwk_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  lfsr_state_t lfsr_poly_i,
  input  logic        visit_valid_i,
  output logic        visit_ready_o,
  input  visit_t      visit_i,
  output logic        ring_req_valid_o,
  input  logic        ring_req_ready_i,
  output ring_req_t   ring_req_o,
  input  logic        ring_valid_i,
  input  sample_duo_t ring_data_i,
  output logic        wb_valid_o,
  input  logic        wb_ready_i,
  output writeback_t  wb_o,
  output logic        be_valid_o,
  input  logic        be_ready_i,
  output be_entry_t   be_entry_o,
  output acc_t        be_acc_o,
  output logic        latch_valid_o,
  output latch_t      latch_o
);

endmodule
