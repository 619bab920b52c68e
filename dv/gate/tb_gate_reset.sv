`timescale 1ps / 1ps

module tb_gate_reset;

  localparam int CorePeriodPs = 1876;
  localparam int SamplePeriodPs = 61096;
  localparam int ResetCycles = 16;
  localparam int CheckCycles = 64;

  logic        clk_core = 1'b0;
  logic        clk_sample = 1'b0;
  logic        rst_core_n = 1'b0;
  logic        rst_sample_n = 1'b0;

  logic        s_axil_awready;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic [ 3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_bready;
  logic        irq;

  always #(CorePeriodPs / 2) clk_core = ~clk_core;
  always #(SamplePeriodPs / 2) clk_sample = ~clk_sample;

  // every input is held at a known idle value, so any x comes from the netlist
  hwk_top dut (
      .clk_core_i      (clk_core),
      .rst_core_ni     (rst_core_n),
      .clk_sample_i    (clk_sample),
      .rst_sample_ni   (rst_sample_n),
      .l1_i_i          (4'h0),
      .l1_q_i          (4'h0),
      .l2_i_i          (4'h0),
      .l2_q_i          (4'h0),
      .s_axil_awaddr_i (16'h0),
      .s_axil_awprot_i (3'h0),
      .s_axil_awvalid_i(1'b0),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_wdata_i  (32'h0),
      .s_axil_wstrb_i  (4'h0),
      .s_axil_wvalid_i (1'b0),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (1'b1),
      .s_axil_araddr_i (16'h0),
      .s_axil_arprot_i (3'h0),
      .s_axil_arvalid_i(1'b0),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (1'b1),
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awcache_o (m_axi_awcache),
      .m_axi_awprot_o  (m_axi_awprot),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (1'b0),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (1'b0),
      .m_axi_bid_i     (4'h0),
      .m_axi_bresp_i   (2'h0),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (m_axi_bready),
      .irq_o           (irq)
  );

  // control outputs under check
  localparam int NumChecked = 18;
  string        names  [NumChecked];
  logic  [39:0] values [NumChecked];
  int           unknown[NumChecked];

  always_comb begin
    values[0]  = 40'(s_axil_awready);
    values[1]  = 40'(s_axil_wready);
    values[2]  = 40'(s_axil_bvalid);
    values[3]  = 40'(s_axil_bresp);
    values[4]  = 40'(s_axil_arready);
    values[5]  = 40'(s_axil_rvalid);
    values[6]  = 40'(s_axil_rresp);
    values[7]  = 40'(m_axi_awvalid);
    values[8]  = 40'(m_axi_awid);
    values[9]  = m_axi_awaddr;
    values[10] = 40'(m_axi_awlen);
    values[11] = 40'({m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot});
    values[12] = 40'(m_axi_wvalid);
    values[13] = 40'(m_axi_wlast);
    values[14] = 40'(m_axi_wstrb);
    values[15] = 40'(m_axi_bready);
    values[16] = 40'(irq);
    values[17] = 40'(^m_axi_wdata);
  end

  initial begin
    int failures;

    names[0]  = "s_axil_awready_o";
    names[1]  = "s_axil_wready_o";
    names[2]  = "s_axil_bvalid_o";
    names[3]  = "s_axil_bresp_o";
    names[4]  = "s_axil_arready_o";
    names[5]  = "s_axil_rvalid_o";
    names[6]  = "s_axil_rresp_o";
    names[7]  = "m_axi_awvalid_o";
    names[8]  = "m_axi_awid_o";
    names[9]  = "m_axi_awaddr_o";
    names[10] = "m_axi_awlen_o";
    names[11] = "m_axi_awsize_o, awburst_o, awcache_o, awprot_o";
    names[12] = "m_axi_wvalid_o";
    names[13] = "m_axi_wlast_o";
    names[14] = "m_axi_wstrb_o";
    names[15] = "m_axi_bready_o";
    names[16] = "irq_o";
    names[17] = "m_axi_wdata_o (data, reported only)";
    failures  = 0;
    for (int i = 0; i < NumChecked; i++) begin
      unknown[i] = 0;
    end

    repeat (ResetCycles) @(posedge clk_sample);
    rst_sample_n = 1'b1;
    @(negedge clk_core);
    rst_core_n = 1'b1;

    // sampled on the falling edge, away from the registers' own edge
    repeat (CheckCycles) begin
      @(negedge clk_core);
      for (int i = 0; i < NumChecked; i++) begin
        if ($isunknown(values[i])) begin
          unknown[i]++;
        end
      end
    end

    for (int i = 0; i < NumChecked; i++) begin
      $display("%-42s %s (unknown in %0d of %0d cycles, last %h)", names[i],
               unknown[i] == 0 ? "known" : "UNKNOWN", unknown[i], CheckCycles, values[i]);
      if (unknown[i] != 0 && i != NumChecked - 1) begin
        failures++;
      end
    end
    if (failures == 0) begin
      $display("TEST PASSED tb_gate_reset: %0d control outputs known for %0d cycles after reset",
               NumChecked - 1, CheckCycles);
    end else begin
      $display("%%Error: tb_gate_reset: %0d control outputs unknown after reset", failures);
    end
    $finish;
  end

endmodule
