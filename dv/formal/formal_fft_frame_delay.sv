module formal_fft_frame_delay
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
#(
    parameter int unsigned Delay = 1
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       first_i,
    input frame_ctl_t ctl_i
);

  localparam int unsigned SinceW = 10;
  localparam logic [SinceW-1:0] SinceMax = '1;

  logic        valid;
  logic        first;
  word_index_t index;
  frame_ctl_t  ctl;

  hwk_fft_frame_delay #(
      .Delay(Delay)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .first_i(first_i),
      .ctl_i  (ctl_i),
      .valid_o(valid),
      .first_o(first),
      .index_o(index),
      .ctl_o  (ctl)
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // the newest two frames in, each with the cycles since its word 0
  logic                    cur_q;
  logic                    prev_q;
  logic       [SinceW-1:0] cur_since_q;
  logic       [SinceW-1:0] prev_since_q;
  frame_ctl_t              cur_ctl_q;
  frame_ctl_t              prev_ctl_q;

  function automatic logic [SinceW-1:0] older(logic [SinceW-1:0] since);
    return (since == SinceMax) ? since : since + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q        <= 1'b0;
      prev_q       <= 1'b0;
      cur_since_q  <= '0;
      prev_since_q <= '0;
      cur_ctl_q    <= '0;
      prev_ctl_q   <= '0;
    end else if (first_i) begin
      cur_q        <= 1'b1;
      prev_q       <= cur_q;
      cur_since_q  <= SinceW'(1);
      prev_since_q <= older(cur_since_q);
      cur_ctl_q    <= ctl_i;
      prev_ctl_q   <= cur_ctl_q;
    end else begin
      cur_since_q  <= older(cur_since_q);
      prev_since_q <= older(prev_since_q);
    end
  end

  // a frame is 512 words long
  always_comb begin
    assume (started_q || !rst_ni);
    assume (!first_i || !cur_q || (32'(cur_since_q) >= FftWords));
  end

  // expected output frame
  logic              cur_out;
  logic              prev_out;
  logic [SinceW-1:0] cur_word;
  logic [SinceW-1:0] prev_word;

  assign cur_word  = cur_since_q - SinceW'(Delay);
  assign prev_word = prev_since_q - SinceW'(Delay);
  assign cur_out   = cur_q && (32'(cur_since_q) >= Delay) && (32'(cur_word) < FftWords);
  assign prev_out  = prev_q && (32'(prev_since_q) >= Delay) && (32'(prev_word) < FftWords);

  always_comb begin
    if (rst_ni) begin
      // every frame leaves once, exactly Delay cycles later, with its own control record
      assert (valid == (cur_out || prev_out));
      assert (first == ((cur_out && (cur_word == '0)) || (prev_out && (prev_word == '0))));
      assert (!cur_out || ((ctl == cur_ctl_q) && (32'(index) == 32'(cur_word))));
      assert (!prev_out || ((ctl == prev_ctl_q) && (32'(index) == 32'(prev_word))));

      // induction helpers
      assert (!cur_q || (cur_since_q != '0));
      assert (!prev_q || cur_q);
      assert (!prev_q || (prev_since_q == SinceMax)
              || (32'(prev_since_q) >= 32'(cur_since_q) + FftWords));
    end
  end

  if (Delay > 1) begin : g_pending
    logic waiting;

    assign waiting = cur_q && (32'(cur_since_q) < Delay);

    always_comb begin
      if (rst_ni) begin
        assert (dut.g_count.pending_q == waiting);
        assert (!waiting || ((32'(dut.g_count.count_q) == Delay - 32'(cur_since_q))
                && (dut.g_count.pending_ctl_q == cur_ctl_q)));
      end
    end
  end

endmodule
