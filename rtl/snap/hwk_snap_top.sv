`include "hwk_assert.svh"

module hwk_snap_top
  import hwk_pkg::*;
  import hwk_snap_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         stream_valid_i,
    input  band_pair_t                   stream_i,
    input  sample_index_t                sample_index_i,
    input  logic                         sample_loss_i,
    output logic                         snap_next_valid_o,
    output sample_index_t                snap_next_o,
    input  logic                         snap_take_i,
    input  logic          [NumBands-1:0] search_busy_i,
    input  logic                         rd_valid_i,
    input  snap_rd_req_t                 rd_req_i,
    output snap_word_t                   rd_data_o,
    output snap_status_t  [NumBands-1:0] status_o,
    output logic                         release_o,
    input  reg_req_t                     reg_req_i,
    output reg_rsp_t                     reg_rsp_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Stream, index and control inputs are registered at the port, because the
  // 64-bit index compares behind them do not fit the input budget. The pair
  // and its index are delayed together, and the bus allows the extra cycle.
  // The read request is registered too, because its band select and address
  // fan out to both rams, and SnapReadLatency counts the extra cycle.
  logic                         stream_valid_q;
  band_pair_t                   stream_q;
  sample_index_t                sample_index_q;
  logic                         sample_loss_q;
  logic          [NumBands-1:0] search_busy_q;
  reg_req_t                     reg_req_q;
  logic                         rd_valid_q;
  snap_rd_req_t                 rd_req_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_q <= 1'b0;
      stream_q <= '0;
      sample_index_q <= '0;
      sample_loss_q <= 1'b0;
      search_busy_q <= '0;
      reg_req_q <= '0;
      rd_valid_q <= 1'b0;
      rd_req_q <= '0;
    end else begin
      stream_valid_q <= stream_valid_i;
      stream_q <= stream_i;
      sample_index_q <= sample_index_i;
      sample_loss_q <= sample_loss_i;
      search_busy_q <= search_busy_i;
      reg_req_q <= reg_req_i;
      rd_valid_q <= rd_valid_i;
      rd_req_q <= rd_req_i;
    end
  end

  logic          [NumBands-1:0] start;
  sample_index_t                start_sample;
  carr_rate_t    [NumBands-1:0] if_rate;
  shift_t        [NumBands-1:0] shift;
  logic                         release_pulse;

  hwk_snap_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .reg_req_i        (reg_req_q),
      .reg_rsp_o        (reg_rsp_o),
      .sample_index_i   (sample_index_q),
      .search_busy_i    (search_busy_q),
      .status_i         (status_o),
      .start_o          (start),
      .start_sample_o   (start_sample),
      .if_rate_o        (if_rate),
      .shift_o          (shift),
      .release_o        (release_pulse),
      .snap_next_valid_o(snap_next_valid_o),
      .snap_next_o      (snap_next_o),
      .snap_take_i      (snap_take_i)
  );

  // one datapath and ram per band
  sample_t    [NumBands-1:0] band_sample;
  snap_word_t [NumBands-1:0] band_rdata;
  logic       [NumBands-1:0] band_rd_en;

  assign band_sample[BandL1] = stream_q.l1;
  assign band_sample[BandL2] = stream_q.l2;

  for (genvar b = 0; b < NumBands; b++) begin : g_band
    assign band_rd_en[b] = rd_valid_q && (rd_req_q.band == band_e'(b));

    hwk_snap_band u_band (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .start_i       (start[b]),
        .start_sample_i(start_sample),
        .if_rate_i     (if_rate[b]),
        .shift_i       (shift[b]),
        .release_i     (release_pulse),
        .stream_valid_i(stream_valid_q),
        .sample_i      (band_sample[b]),
        .sample_index_i(sample_index_q),
        .sample_loss_i (sample_loss_q),
        .rd_en_i       (band_rd_en[b]),
        .rd_addr_i     (rd_req_q.addr),
        .rd_data_o     (band_rdata[b]),
        .status_o      (status_o[b])
    );
  end

  // read data, three cycles after the request
  band_e      rd_band_q;
  snap_word_t rd_data_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rd_band_q <= BandL1;
      rd_data_q <= '0;
    end else begin
      if (rd_valid_q) begin
        rd_band_q <= rd_req_q.band;
      end
      rd_data_q <= band_rdata[rd_band_q];
    end
  end

  assign rd_data_o = rd_data_q;
  assign release_o = release_pulse;

  `HWK_ASSERT(read_in_range_a, rd_valid_i |-> (32'(rd_req_i.addr) < SnapWords), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(outputs_known_a, {snap_next_valid_o, release_o, reg_rsp_o.ready}, clk_i, rst_ni)

endmodule
