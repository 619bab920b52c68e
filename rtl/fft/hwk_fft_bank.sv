`include "hwk_assert.svh"

module hwk_fft_bank
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        en_i,
    input  logic        we_i,
    input  word_index_t addr_i,
    input  fft_cplx_t   wdata_i,
    output fft_cplx_t   rdata_o
);

  localparam int unsigned Halves = 2;
  localparam int unsigned HalfDepth = FftWords / Halves;
  localparam int unsigned HalfAddrW = FftWordW - 1;

  logic                   half;
  logic                   half_q;
  fft_cplx_t [Halves-1:0] rdata;

  assign half = addr_i[FftWordW-1];

  // Two halves of 256 entries map to the small 256 x 32 macros. One array of
  // 512 entries would take a 2048-entry macro and leave three quarters unused.
  for (genvar h = 0; h < Halves; h++) begin : g_half
    hwk_ram_sp #(
        .Depth   (HalfDepth),
        .Width   ($bits(fft_cplx_t)),
        .HoldRead(1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (en_i && (half == 1'(h))),
        .we_i   (we_i),
        .addr_i (addr_i[HalfAddrW-1:0]),
        .wdata_i(wdata_i),
        .rdata_o(rdata[h])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q <= 1'b0;
    end else if (en_i && !we_i) begin
      half_q <= half;
    end
  end

  assign rdata_o = rdata[half_q];

  `HWK_ASSERT_KNOWN(ctrl_known_a, {en_i, we_i}, clk_i, rst_ni)

endmodule
