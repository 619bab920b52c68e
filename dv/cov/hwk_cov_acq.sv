module hwk_cov_acq
  import hwk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] busy_i,
    input logic       rec_valid_i,
    input record_t    rec_i,
    input logic       done_i
);

  logic [63:0] header;
  logic        cm;
  logic [ 3:0] status;
  logic [ 5:0] bin_count;
  logic [ 4:0] length;
  logic        busy_q;
  logic        rst_q;

  assign header    = rec_i[63:0];
  assign cm        = header[41];
  assign status    = header[51:48];
  assign bin_count = rec_i[325:320];
  assign length    = rec_i[332:328];

  always_ff @(posedge clk_i) begin
    busy_q <= |busy_i;
    rst_q  <= rst_ni;
  end

  // records by kind and status
  ca_record: cover property (@(posedge clk_i) rec_valid_i && !cm && (status == 4'd0));
  cm_record: cover property (@(posedge clk_i) rec_valid_i && cm && (status == 4'd0));
  cm_no_latch: cover property (@(posedge clk_i) rec_valid_i && cm && (status == 4'd1));
  cm_no_lock: cover property (@(posedge clk_i) rec_valid_i && cm && (status == 4'd2));
  cm_no_bit_sync: cover property (@(posedge clk_i) rec_valid_i && cm && (status == 4'd3));
  accumulator_saturated: cover property (@(posedge clk_i) rec_valid_i && header[56]);
  product_saturated: cover property (@(posedge clk_i) rec_valid_i && header[57]);
  fft_saturated: cover property (@(posedge clk_i) rec_valid_i && header[58]);

  // one millisecond or one segment over two or more bins
  ca_length_one_bins: cover property (@(posedge clk_i) rec_valid_i && !cm && (status == 4'd0)
                                      && (length == 5'd1) && (bin_count > 6'd1));
  cm_length_one_bins: cover property (@(posedge clk_i) rec_valid_i && cm && (status == 4'd0)
                                      && (length == 5'd1) && (bin_count > 6'd1));

  search_done: cover property (@(posedge clk_i) done_i);
  reset_in_search: cover property (@(posedge clk_i) rst_q && !rst_ni && busy_q);

endmodule

bind hwk_acq_top hwk_cov_acq u_cov_acq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .busy_i     (search_busy_o),
    .rec_valid_i(rec_valid_o),
    .rec_i      (rec_o),
    .done_i     (irq_done_o)
);
