module hwk_meas_top
  import hwk_pkg::*;
(
  input  logic          clk_i,
  input  logic          rst_ni,
  output logic          epoch_next_valid_o,
  output sample_index_t epoch_next_o,
  input  logic          epoch_take_i,
  input  logic          latch_valid_i,
  input  latch_t        latch_i,
  input  logic          fields_valid_i,
  input  epoch_fields_t fields_i,
  input  logic          marker_valid_i,
  input  block_t        marker_block_i,
  input  chan_mode_e [NumChannels-1:0] chan_mode_i,
  input  generation_t [NumChannels-1:0] chan_gen_i,
  input  channel_mask_t overrun_i,
  input  logic          sample_loss_i,
  output logic          rec_valid_o,
  output record_t       rec_o,
  output logic          irq_epoch_o,
  input  reg_req_t      reg_req_i,
  output reg_rsp_t      reg_rsp_o
);

endmodule
