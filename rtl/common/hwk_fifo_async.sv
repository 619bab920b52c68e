`include "hwk_assert.svh"

// gray-pointer asynchronous fifo; pointers cross through hwk_sync2 only
module hwk_fifo_async #(
    parameter int unsigned Width = 8,
    parameter int unsigned DepthLog2 = 3
) (
    input  logic             wr_clk_i,
    input  logic             wr_rst_ni,
    input  logic             wr_valid_i,
    output logic             wr_ready_o,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_clk_i,
    input  logic             rd_rst_ni,
    output logic             rd_valid_o,
    input  logic             rd_ready_i,
    output logic [Width-1:0] rd_data_o
);

  localparam int unsigned Depth = 1 << DepthLog2;
  localparam int unsigned PtrW = DepthLog2 + 1;

  logic [Width-1:0] mem_q[Depth];

  logic [PtrW-1:0] wr_bin_q;
  logic [PtrW-1:0] wr_gray_q;
  logic [PtrW-1:0] rd_gray_in_wr;
  logic [PtrW-1:0] rd_bin_q;
  logic [PtrW-1:0] rd_gray_q;
  logic [PtrW-1:0] wr_gray_in_rd;
  logic [PtrW-1:0] wr_bin_next;
  logic [PtrW-1:0] rd_bin_next;
  logic push;
  logic pop;

  function automatic logic [PtrW-1:0] to_gray(logic [PtrW-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // write side
  assign wr_ready_o = (wr_gray_q != {~rd_gray_in_wr[PtrW-1:PtrW-2], rd_gray_in_wr[PtrW-3:0]});
  assign push = wr_valid_i && wr_ready_o;
  assign wr_bin_next = wr_bin_q + PtrW'(push);

  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      mem_q[wr_bin_q[DepthLog2-1:0]] <= wr_data_i;
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= to_gray(wr_bin_next);
    end
  end

  hwk_sync2 #(
      .Width(PtrW)
  ) u_rd_ptr_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (rd_gray_in_wr)
  );

  // read side
  assign rd_valid_o = (rd_gray_q != wr_gray_in_rd);
  assign pop = rd_valid_o && rd_ready_i;
  assign rd_bin_next = rd_bin_q + PtrW'(pop);
  assign rd_data_o = mem_q[rd_bin_q[DepthLog2-1:0]];

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= to_gray(rd_bin_next);
    end
  end

  hwk_sync2 #(
      .Width(PtrW)
  ) u_wr_ptr_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (wr_gray_in_rd)
  );

  `HWK_ASSERT(no_push_full_a, wr_valid_i && !wr_ready_o |=> $stable(wr_bin_q), wr_clk_i, wr_rst_ni)
  `HWK_ASSERT(rd_hold_a, rd_valid_o && !rd_ready_i |=> rd_valid_o, rd_clk_i, rd_rst_ni)

  // push numbers kept beside the data
  logic [PtrW:0] push_count_q;
  logic [PtrW:0] pop_count_q;
  logic [PtrW:0] slot_push_q  [Depth];
  logic [PtrW:0] push_seen_q;
  logic [PtrW:0] pop_seen_q;
  logic [   1:0] rd_quiet_q;
  logic [   1:0] wr_quiet_q;
  logic [PtrW:0] held;
  logic          both_up;

  assign held = push_count_q - pop_count_q;
  assign both_up = wr_rst_ni && rd_rst_ni;

  always_ff @(posedge wr_clk_i) begin
    if (push) begin
      slot_push_q[wr_bin_q[DepthLog2-1:0]] <= push_count_q;
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      push_count_q <= '0;
      pop_seen_q   <= '0;
      wr_quiet_q   <= '0;
    end else begin
      push_count_q <= push_count_q + (PtrW + 1)'(push);
      pop_seen_q   <= pop_count_q;
      if (pop_count_q != pop_seen_q) begin
        wr_quiet_q <= '0;
      end else if (wr_quiet_q != 2'd3) begin
        wr_quiet_q <= wr_quiet_q + 1'b1;
      end
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      pop_count_q <= '0;
      push_seen_q <= '0;
      rd_quiet_q  <= '0;
    end else begin
      pop_count_q <= pop_count_q + (PtrW + 1)'(pop);
      push_seen_q <= push_count_q;
      if (push_count_q != push_seen_q) begin
        rd_quiet_q <= '0;
      end else if (rd_quiet_q != 2'd3) begin
        rd_quiet_q <= rd_quiet_q + 1'b1;
      end
    end
  end

  `HWK_ASSERT(held_bound_a, held <= (PtrW + 1)'(Depth), rd_clk_i, both_up)
  `HWK_ASSERT(read_in_order_a, rd_valid_o |-> slot_push_q[rd_bin_q[DepthLog2-1:0]] == pop_count_q,
              rd_clk_i, both_up)
  `HWK_ASSERT(read_progress_a,
              rd_quiet_q != '0 && push_count_q == push_seen_q && held != '0 |-> rd_valid_o,
              rd_clk_i, both_up)
  `HWK_ASSERT(
      write_progress_a,
      wr_quiet_q != '0 && pop_count_q == pop_seen_q && held != (PtrW + 1)'(Depth) |-> wr_ready_o,
      wr_clk_i, both_up)

endmodule
