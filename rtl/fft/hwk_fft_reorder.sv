`include "hwk_assert.svh"

module hwk_fft_reorder
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        in_valid_i,
    input  logic        in_first_i,
    input  word_index_t in_index_i,
    input  frame_ctl_t  in_ctl_i,
    input  fft_word_t   in_data_i,
    output logic        out_valid_o,
    output logic        out_first_o,
    output frame_ctl_t  out_ctl_o,
    output fft_word_t   out_data_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned SampleW = $bits(fft_cplx_t);
  localparam int unsigned RevW = FftWordW - 2;

  logic                                                 write_sel_q;
  frame_ctl_t                                           write_ctl_q;
  logic                                                 write_last;
  logic                                                 read_start_q;
  logic                                                 read_active_q;
  logic                                                 read_sel_q;
  word_index_t                                          read_index_q;
  frame_ctl_t                                           read_ctl_q;
  logic        [   RevW-1:0]                            read_rev;
  logic                                                 fetch_sel_q;
  logic        [        1:0]                            fetch_swap_q;
  logic        [Buffers-1:0][FftLanes-1:0][SampleW-1:0] bank_rdata;
  fft_word_t                                            out_q;
  word_index_t                                          out_index;
  logic                                                 unused_out;

  assign write_last = in_valid_i && (in_index_i == word_index_t'(FftWords - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_sel_q   <= 1'b0;
      write_ctl_q   <= '0;
      read_start_q  <= 1'b0;
      read_active_q <= 1'b0;
      read_sel_q    <= 1'b0;
      read_index_q  <= '0;
      read_ctl_q    <= '0;
    end else begin
      read_start_q <= write_last;
      if (in_first_i) begin
        write_ctl_q <= in_ctl_i;
      end
      if (write_last) begin
        write_sel_q   <= !write_sel_q;
        read_active_q <= 1'b1;
        read_sel_q    <= write_sel_q;
        read_index_q  <= '0;
        read_ctl_q    <= write_ctl_q;
      end else if (read_active_q) begin
        read_active_q <= (read_index_q != word_index_t'(FftWords - 1));
        read_index_q  <= read_index_q + word_index_t'(1);
      end
    end
  end

  // The stages leave sample n in lane n % 4 of word n / 4, and bin k is sample
  // bitrev11(k). Bank (b1 ^ b9, b0 ^ b10) lets a write spread one word over the
  // banks and a read gather the four samples that differ in b10 and b9.
  always_comb begin
    for (int i = 0; i < RevW; i++) begin
      read_rev[i] = read_index_q[RevW-1-i];
    end
  end

  for (genvar b = 0; b < Buffers; b++) begin : g_buffer
    for (genvar j = 0; j < FftLanes; j++) begin : g_bank
      localparam logic BankLow = 1'(j % 2);
      localparam logic BankHigh = 1'(j / 2);

      logic        write;
      logic        read;
      logic        out_low;
      logic        out_high;
      word_index_t addr;
      fft_cplx_t   wdata;

      assign write = in_valid_i && (write_sel_q == 1'(b));
      assign read = read_active_q && (read_sel_q == 1'(b));
      assign out_low = BankLow ^ read_index_q[FftWordW-1];
      assign out_high = BankHigh ^ read_index_q[FftWordW-2];
      assign addr = write ? in_index_i : {out_low, out_high, read_rev};
      assign wdata = in_data_i[{BankHigh^in_index_i[FftWordW-2], BankLow^in_index_i[FftWordW-1]}];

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

  // lane o of output word W reads bank o ^ (W8, W7)
  always_ff @(posedge clk_i) begin
    fetch_sel_q  <= read_sel_q;
    fetch_swap_q <= {read_index_q[FftWordW-2], read_index_q[FftWordW-1]};
    for (int l = 0; l < FftLanes; l++) begin
      out_q[l] <= bank_rdata[fetch_sel_q][2'(l)^fetch_swap_q];
    end
  end

  assign out_data_o = out_q;

  hwk_fft_frame_delay #(
      .Delay(2)
  ) u_out_frame (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(read_start_q),
      .ctl_i  (read_ctl_q),
      .valid_o(out_valid_o),
      .first_o(out_first_o),
      .index_o(out_index),
      .ctl_o  (out_ctl_o)
  );


  assign unused_out = ^out_index;

  `HWK_ASSERT(frame_start_a, in_first_i |-> in_valid_i && in_index_i == '0, clk_i, rst_ni)

endmodule
