module hwk_cov_snap
  import hwk_pkg::*;
  import hwk_snap_pkg::NumBands;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input snap_status_t [NumBands-1:0] status_i,
    input logic                         release_i
);

  logic rst_q;
  logic capturing_q;

  always_ff @(posedge clk_i) begin
    rst_q       <= rst_ni;
    capturing_q <= status_i[BandL1].capturing || status_i[BandL2].capturing;
  end

  capture_l1: cover property (@(posedge clk_i) status_i[BandL1].capturing);
  capture_l2: cover property (@(posedge clk_i) status_i[BandL2].capturing);
  capture_invalid: cover property (@(posedge clk_i) status_i[BandL1].invalid ||
      status_i[BandL2].invalid);
  snapshot_released: cover property (@(posedge clk_i) release_i);
  reset_in_capture: cover property (@(posedge clk_i) rst_q && !rst_ni && capturing_q);

endmodule

bind hwk_snap_top hwk_cov_snap u_cov_snap (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .status_i (status_o),
    .release_i(release_o)
);
