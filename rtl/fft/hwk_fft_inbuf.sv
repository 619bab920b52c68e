`include "hwk_assert.svh"

module hwk_fft_inbuf
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  logic        in_first_i,
    input  frame_ctl_t  in_ctl_i,
    input  fft_word_t   in_data_i,
    output logic        out_valid_o,
    output logic        out_first_o,
    output word_index_t out_index_o,
    output frame_ctl_t  out_ctl_o,
    output norm_t       out_norm_o,
    output fft_word_t   out_data_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned SampleW = $bits(fft_cplx_t);

  word_index_t                                          write_index_q;
  logic                                                 write_sel_q;
  frame_ctl_t                                           write_ctl_q;
  mag_t                                                 peak_q;
  mag_t                                                 word_peak;
  logic                                                 write_last;
  logic                                                 read_start_q;
  logic                                                 read_active_q;
  logic                                                 read_sel_q;
  word_index_t                                          read_index_q;
  frame_ctl_t                                           read_ctl_q;
  norm_t                                                read_norm_q;
  logic                                                 fetch_sel_q;
  logic                                                 fetch_swap_q;
  norm_t                                                fetch_norm_q;
  logic        [Buffers-1:0][FftLanes-1:0][SampleW-1:0] bank_rdata;
  fft_word_t                                            fetched;
  fft_word_t                                            routed_q;
  norm_t                                                routed_norm_q;
  fft_word_t                                            out_q;
  norm_t       [        2:0]                            norm_line_q;

  // Peak of the frame as it is written. The smallest clrsb over the frame is
  // the leading zero count of the OR of all magnitudes.
  always_comb begin
    word_peak = '0;
    for (int l = 0; l < FftLanes; l++) begin
      word_peak = word_peak | magnitude(in_data_i[l].re) | magnitude(in_data_i[l].im);
    end
  end

  assign write_last = in_valid_i && (write_index_q == word_index_t'(FftWords - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
      write_sel_q   <= 1'b0;
      write_ctl_q   <= '0;
      peak_q        <= '0;
      read_start_q  <= 1'b0;
      read_active_q <= 1'b0;
      read_sel_q    <= 1'b0;
      read_index_q  <= '0;
      read_ctl_q    <= '0;
      read_norm_q   <= '0;
    end else begin
      read_start_q <= write_last;
      if (in_valid_i) begin
        write_index_q <= write_index_q + word_index_t'(1);
        peak_q        <= in_first_i ? word_peak : peak_q | word_peak;
      end
      if (in_first_i) begin
        write_ctl_q <= in_ctl_i;
      end
      if (write_last) begin
        write_sel_q   <= !write_sel_q;
        read_active_q <= 1'b1;
        read_sel_q    <= write_sel_q;
        read_index_q  <= '0;
        read_ctl_q    <= write_ctl_q;
        read_norm_q   <= leading_zeros(peak_q | word_peak);
      end else if (read_active_q) begin
        read_active_q <= (read_index_q != word_index_t'(FftWords - 1));
        read_index_q  <= read_index_q + word_index_t'(1);
      end
    end
  end

  // Bank (b1, b0 ^ b10) holds sample n at word n / 4, so a write spreads one
  // input word over the four banks, and a read gathers b10 = 0 and b10 = 1 of
  // the same b9..b2 and b0. Lanes leave as (b1, b10) in the order (b9..b2, b0).
  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    for (genvar j = 0; j < FftLanes; j++) begin : g_bank
      localparam logic BankLow = 1'(j % 2);
      localparam int unsigned BankHigh = j / 2;

      logic        write;
      logic        read;
      word_index_t addr;
      fft_cplx_t   wdata;

      assign write = in_valid_i && (write_sel_q == 1'(b));
      assign read = read_active_q && (read_sel_q == 1'(b));
      assign addr = write ? write_index_q : {BankLow ^ read_index_q[0], read_index_q[FftWordW-1:1]};
      assign wdata = write_index_q[FftWordW-1] ?
          in_data_i[2*BankHigh+(1-BankLow)] : in_data_i[2*BankHigh+BankLow];

      hwk_fft_bank u_bank (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (write || read),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(wdata),
          .rdata_o(bank_rdata[b][j])
      );

      `HWK_ASSERT(ping_pong_a, !(write && read), clk_i, rst_ni)
    end
  end

  // route banks to lanes, then normalize
  always_ff @(posedge clk_i) begin
    fetch_sel_q  <= read_sel_q;
    fetch_swap_q <= read_index_q[0];
    fetch_norm_q <= read_norm_q;
  end

  for (genvar l = 0; l < FftLanes; l++) begin : g_route
    assign fetched[l] = fetch_swap_q ? bank_rdata[fetch_sel_q][l^1] : bank_rdata[fetch_sel_q][l];
  end

  always_ff @(posedge clk_i) begin
    routed_q      <= fetched;
    routed_norm_q <= fetch_norm_q;
    for (int l = 0; l < FftLanes; l++) begin
      out_q[l].re <= routed_q[l].re <<< routed_norm_q;
      out_q[l].im <= routed_q[l].im <<< routed_norm_q;
    end
  end

  assign out_data_o = out_q;

  hwk_fft_frame_delay #(
      .Delay(3)
  ) u_out_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(read_start_q),
      .ctl_i  (read_ctl_q),
      .valid_o(out_valid_o),
      .first_o(out_first_o),
      .index_o(out_index_o),
      .ctl_o  (out_ctl_o)
  );

  // norm of the frame now leaving
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_line_q <= '0;
    end else begin
      norm_line_q <= {norm_line_q[1:0], read_norm_q};
    end
  end

  assign out_norm_o = norm_line_q[2];

  `HWK_ASSERT(frame_start_a, in_valid_i |-> in_first_i == (write_index_q == '0), clk_i, rst_ni)
  `HWK_ASSERT(frame_contiguous_a, (write_index_q != '0) |-> in_valid_i, clk_i, rst_ni)

endmodule
