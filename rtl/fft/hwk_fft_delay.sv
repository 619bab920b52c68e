`include "hwk_assert.svh"

module hwk_fft_delay #(
    parameter int unsigned Width = 128,
    parameter int unsigned Delay = 1,
    parameter bit          Ram   = (Width * Delay >= 4096)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  // A line of exactly 4,096 bits also goes to a macro, which with its hold
  // registers costs 3,500 fewer cells for about the same area.
  if (!Ram) begin : g_flops

    logic [Delay-1:0][Width-1:0] line_q;
    logic                        unused_rst;

    assign unused_rst = rst_ni;

    always_ff @(posedge clk_i) begin
      line_q[0] <= data_i;
      for (int i = 1; i < Delay; i++) begin
        line_q[i] <= line_q[i-1];
      end
    end

    assign data_o = line_q[Delay-1];

  end else begin : g_ram

    // Two words share one ram entry, written on odd cycles and read on even
    // ones, so a single-port macro carries a read and a write every cycle.
    localparam int unsigned Depth = Delay / 2;
    localparam int unsigned AddrW = $clog2(Depth);

    logic               phase_q;
    logic [  AddrW-1:0] pair_q;
    logic [  AddrW-1:0] pair_next;
    logic [  AddrW-1:0] addr;
    logic [  Width-1:0] hold_q;
    logic [2*Width-1:0] rdata;
    logic [  Width-1:0] second_q;
    logic [  Width-1:0] out_q;

    assign pair_next = (pair_q == AddrW'(Depth - 1)) ? '0 : pair_q + AddrW'(1);
    assign addr      = phase_q ? pair_q : pair_next;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q <= 1'b0;
        pair_q  <= '0;
      end else begin
        phase_q <= !phase_q;
        if (phase_q) begin
          pair_q <= pair_next;
        end
      end
    end

    hwk_ram_sp #(
        .Depth   (Depth),
        .Width   (2 * Width),
        .HoldRead(1'b0)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (1'b1),
        .we_i   (phase_q),
        .addr_i (addr),
        .wdata_i({data_i, hold_q}),
        .rdata_o(rdata)
    );

    // The ram word is valid only in the cycle after its read, so the second
    // word of the pair is kept for one cycle here.
    always_ff @(posedge clk_i) begin
      if (!phase_q) begin
        hold_q <= data_i;
      end
      second_q <= rdata[2*Width-1:Width];
      out_q    <= phase_q ? rdata[Width-1:0] : second_q;
    end

    assign data_o = out_q;

    if (Delay % 2 != 0 || Delay < 4) begin : g_bad_delay
      $error("hwk_fft_delay: ram delay %0d must be even and at least 4", Delay);
    end

  end

endmodule
