`include "hwk_assert.svh"

module hwk_fifo_sync #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;
  assign out_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  `HWK_ASSERT(no_push_when_full_a, in_valid_i && !in_ready_o && !pop |=> $stable(count_q), clk_i,
              rst_ni)
  `HWK_ASSERT(count_bound_a, 32'(count_q) <= Depth, clk_i, rst_ni)
  `HWK_ASSERT(out_hold_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o),
              clk_i, rst_ni)

endmodule
