`include "hwk_assert.svh"

module hwk_fft_frame_delay
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter int unsigned Delay = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        first_i,
    input  frame_ctl_t  ctl_i,
    output logic        valid_o,
    output logic        first_o,
    output word_index_t index_o,
    output frame_ctl_t  ctl_o
);

  logic        start;
  frame_ctl_t  start_ctl;
  logic        valid_q;
  logic        first_q;
  word_index_t index_q;
  frame_ctl_t  ctl_q;

  // pending start
  if (Delay == 1) begin : g_direct
    assign start     = first_i;
    assign start_ctl = ctl_i;
  end else begin : g_count
    localparam int unsigned CountW = $clog2(Delay);

    logic                    pending_q;
    logic       [CountW-1:0] count_q;
    frame_ctl_t              pending_ctl_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q     <= 1'b0;
        count_q       <= '0;
        pending_ctl_q <= '0;
      end else if (first_i) begin
        pending_q     <= 1'b1;
        count_q       <= CountW'(Delay - 1);
        pending_ctl_q <= ctl_i;
      end else if (pending_q) begin
        pending_q <= (count_q != CountW'(1));
        count_q   <= count_q - CountW'(1);
      end
    end

    assign start     = pending_q && (count_q == CountW'(1));
    assign start_ctl = pending_ctl_q;

    // frames are longer than the delay, so one start is pending at most
    `HWK_ASSERT(one_pending_a, first_i |-> !pending_q, clk_i, rst_ni)
  end

  // delayed frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      first_q <= 1'b0;
      index_q <= '0;
      ctl_q   <= '0;
    end else if (start) begin
      valid_q <= 1'b1;
      first_q <= 1'b1;
      index_q <= '0;
      ctl_q   <= start_ctl;
    end else begin
      first_q <= 1'b0;
      if (valid_q) begin
        valid_q <= (index_q != word_index_t'(FftWords - 1));
        index_q <= index_q + word_index_t'(1);
      end
    end
  end

  assign valid_o = valid_q;
  assign first_o = first_q;
  assign index_o = index_q;
  assign ctl_o   = ctl_q;

  if (Delay < 1 || Delay >= FftWords) begin : g_bad_delay
    $error("hwk_fft_frame_delay: delay %0d out of range", Delay);
  end

endmodule
