module hwk_lock_top
  import hwk_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  logic      clear_valid_i,
  input  channel_t  clear_chan_i,
  input  logic      in_valid_i,
  output logic      in_ready_o,
  input  lock_in_t  in_i,
  output logic      out_valid_o,
  output lock_out_t out_o,
  input  reg_req_t  reg_req_i,
  output reg_rsp_t  reg_rsp_o
);

endmodule
