module formal_fifo_async #(
    parameter int unsigned Width = 4,
    parameter int unsigned DepthLog2 = 2
) (
    input logic wr_clk_i,
    input logic rd_clk_i,
    input logic rst_core_ni,
    input logic wr_valid_i,
    input logic rd_ready_i
);

  localparam int unsigned Depth = 1 << DepthLog2;

  // write side reset as in the sample port
  logic wr_rst_n;

  hwk_rst_sync u_wr_rst_sync (
      .clk_i (wr_clk_i),
      .rst_ni(rst_core_ni),
      .rst_no(wr_rst_n)
  );

  logic             wr_ready;
  logic             rd_valid;
  logic [Width-1:0] rd_data;
  logic [Width-1:0] wr_seq_q;
  logic [Width-1:0] rd_seq_q;

  hwk_fifo_async #(
      .Width    (Width),
      .DepthLog2(DepthLog2)
  ) dut (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (wr_rst_n),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready),
      .wr_data_i (wr_seq_q),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rst_core_ni),
      .rd_valid_o(rd_valid),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data)
  );

  // pairs carry their sequence number
  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_seq_q <= '0;
    end else if (wr_valid_i && wr_ready) begin
      wr_seq_q <= wr_seq_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      rd_seq_q <= '0;
    end else if (rd_valid && rd_ready_i) begin
      rd_seq_q <= rd_seq_q + 1'b1;
    end
  end

  // clock edges since the other side last moved
  logic [Width-1:0] wr_seen_q;
  logic [Width-1:0] rd_seen_q;
  logic [      1:0] rd_quiet_q;
  logic [      1:0] wr_quiet_q;

  always_ff @(posedge rd_clk_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      wr_seen_q  <= '0;
      rd_quiet_q <= '0;
    end else begin
      wr_seen_q <= wr_seq_q;
      if (wr_seq_q != wr_seen_q) begin
        rd_quiet_q <= '0;
      end else if (rd_quiet_q != 2'd3) begin
        rd_quiet_q <= rd_quiet_q + 1'b1;
      end
    end
  end

  always_ff @(posedge wr_clk_i or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      rd_seen_q  <= '0;
      wr_quiet_q <= '0;
    end else begin
      rd_seen_q <= rd_seq_q;
      if (rd_seq_q != rd_seen_q) begin
        wr_quiet_q <= '0;
      end else if (wr_quiet_q != 2'd3) begin
        wr_quiet_q <= wr_quiet_q + 1'b1;
      end
    end
  end

  logic [Width-1:0] held;
  logic             both_up;

  assign held = wr_seq_q - rd_seq_q;
  assign both_up = rst_core_ni && wr_rst_n;

  // the core reset is held until the first core clock edge and may assert again at any time
  logic started_q = 1'b0;

  always_ff @(posedge rd_clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_core_ni);
  end

  always_comb begin
    if (both_up) begin
      assert (held <= Width'(Depth));
      assert (!rd_valid || rd_data == rd_seq_q);
      assert (!(rd_quiet_q != '0 && wr_seq_q == wr_seen_q && held != '0) || rd_valid);
      assert (!(wr_quiet_q != '0 && rd_seq_q == rd_seen_q && held != Width'(Depth)) || wr_ready);
    end
  end

endmodule
