`timescale 1ns / 1ps

module tb_gate_unit;

  localparam int unsigned Width = 8;
  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned Cycles = 20000;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              in_valid = 1'b0;
  logic [ Width-1:0] in_data = '0;
  logic              out_ready = 1'b0;

  logic              rtl_in_ready;
  logic              rtl_out_valid;
  logic [ Width-1:0] rtl_out_data;
  logic [CountW-1:0] rtl_count;
  logic              gate_in_ready;
  logic              gate_out_valid;
  logic [ Width-1:0] gate_out_data;
  logic [CountW-1:0] gate_count;

  int                errors = 0;
  int                resets = 0;
  int                pops = 0;

  always #5 clk = ~clk;

  hwk_fifo_sync #(
      .Width(Width),
      .Depth(Depth)
  ) u_rtl (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (rtl_in_ready),
      .in_data_i  (in_data),
      .out_valid_o(rtl_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (rtl_out_data),
      .count_o    (rtl_count)
  );

  hwk_fifo_sync_mapped u_gates (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (gate_in_ready),
      .in_data_i  (in_data),
      .out_valid_o(gate_out_valid),
      .out_ready_i(out_ready),
      .out_data_o (gate_out_data),
      .count_o    (gate_count)
  );

  // the storage has no reset, so the data is compared only while valid
  task automatic compare(int cycle);
    logic mismatch;
    mismatch = {rtl_in_ready, rtl_out_valid, rtl_count}
        !== {gate_in_ready, gate_out_valid, gate_count};
    if (rtl_out_valid && rtl_out_data !== gate_out_data) mismatch = 1'b1;
    if (mismatch) begin
      if (errors < 10) begin
        $display("cycle %0d: rtl ready %b valid %b data %h count %0d, %s", cycle, rtl_in_ready,
                 rtl_out_valid, rtl_out_data, rtl_count,
                 $sformatf("gates ready %b valid %b data %h count %0d", gate_in_ready,
                           gate_out_valid, gate_out_data, gate_count));
      end
      errors++;
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      compare(cycle);
      if (rtl_out_valid && out_ready) pops++;

      // reset asserted away from the clock edge now and then
      if ($urandom_range(499, 0) == 0) begin
        #2 rst_n = 1'b0;
        resets++;
        #1 compare(cycle);
        #1 rst_n = 1'b1;
      end

      in_valid  = ($urandom_range(3, 0) != 0);
      in_data   = Width'($urandom);
      out_ready = ($urandom_range(2, 0) != 0);
    end

    $display("%0d cycles, %0d resets, %0d words read, %0d mismatches", Cycles, resets, pops,
             errors);
    if (errors == 0 && resets > 0 && pops > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
