`include "hwk_assert.svh"

module hwk_env_axi_mem
  import hwk_env_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic [3:0]  awid_i,
  input  logic [39:0] awaddr_i,
  input  logic [7:0]  awlen_i,
  input  logic [2:0]  awsize_i,
  input  logic [1:0]  awburst_i,
  input  logic [3:0]  awcache_i,
  input  logic [2:0]  awprot_i,
  input  logic        awvalid_i,
  output logic        awready_o,
  input  logic [63:0] wdata_i,
  input  logic [7:0]  wstrb_i,
  input  logic        wlast_i,
  input  logic        wvalid_i,
  output logic        wready_o,
  output logic [3:0]  bid_o,
  output logic [1:0]  bresp_o,
  output logic        bvalid_o,
  input  logic        bready_i
);
  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    logic [63:0] data[8];
    logic [1:0]  resp;
    longint      index;
  } burst_t;

  hwk_env_rng  rng;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned b_valid_percent = 100;
  logic [1:0]  inject[longint];
  logic [63:0] mem[logic [39:0]];
  burst_t      completed[$];
  int          errors = 0;

  burst_t      addresses[$];
  logic [63:0] beats[$];
  burst_t      responses[$];
  longint      aw_count = 0;
  int          w_beat = 0;
  bit          b_busy = 1'b0;

  function automatic void inject_error(longint burst_index, logic [1:0] resp);
    inject[burst_index] = resp;
  endfunction

  function automatic void set_backpressure(int unsigned aw_percent, int unsigned w_percent,
                                           int unsigned b_percent);
    aw_ready_percent = aw_percent;
    w_ready_percent = w_percent;
    b_valid_percent = b_percent;
  endfunction

  function automatic void check(bit condition, string text);
    if (!condition) begin
      errors++;
      if (errors <= 10) $display("[axi_mem] %s", text);
    end
  endfunction

  initial rng = new(64'h0A11);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      addresses.delete();
      beats.delete();
      responses.delete();
      w_beat = 0;
      b_busy = 1'b0;
    end else begin
      // address channel
      if (awvalid_i && awready_o) begin
        burst_t burst;
        burst.id = awid_i;
        burst.addr = awaddr_i;
        burst.index = aw_count;
        burst.resp = inject.exists(aw_count) ? inject[aw_count] : RespOkay;
        check(awlen_i == 8'd7 && awsize_i == 3'd3 && awburst_i == 2'b01,
              $sformatf("burst %0d: len %0d size %0d type %0d", aw_count, awlen_i, awsize_i,
                        awburst_i));
        check(awcache_i == 4'b0011 && awprot_i == 3'b000,
              $sformatf("burst %0d: cache %b prot %b", aw_count, awcache_i, awprot_i));
        check(awaddr_i[5:0] == 6'd0, $sformatf("burst %0d: address %h not 64-byte aligned",
                                                aw_count, awaddr_i));
        addresses.push_back(burst);
        aw_count++;
      end

      // data channel
      if (wvalid_i && wready_o) begin
        check(wstrb_i == 8'hFF, $sformatf("write strobes %h", wstrb_i));
        beats.push_back(wdata_i);
        w_beat = (w_beat + 1) % 8;
      end

      // complete bursts in address order
      while (addresses.size() > 0 && beats.size() >= 8) begin
        burst_t burst;
        burst = addresses.pop_front();
        for (int k = 0; k < 8; k++) burst.data[k] = beats.pop_front();
        if (burst.resp == RespOkay) begin
          for (int k = 0; k < 8; k++) mem[burst.addr+40'(8*k)] = burst.data[k];
        end
        completed.push_back(burst);
        responses.push_back(burst);
      end

      // response channel
      if (bvalid_o && bready_i) begin
        bvalid_o <= 1'b0;
        b_busy = 1'b0;
      end
      if (!b_busy && responses.size() > 0 && rng.chance(b_valid_percent)) begin
        burst_t burst;
        burst = responses.pop_front();
        bvalid_o <= 1'b1;
        bid_o <= burst.id;
        bresp_o <= burst.resp;
        b_busy = 1'b1;
      end

      awready_o <= rng.chance(aw_ready_percent);
      wready_o <= rng.chance(w_ready_percent);
    end
  end

  // master protocol
  `HWK_ASSERT(axi_aw_stable, awvalid_i && !awready_o |=> awvalid_i && $stable(awid_i)
              && $stable(awaddr_i) && $stable(awlen_i) && $stable(awsize_i)
              && $stable(awburst_i) && $stable(awcache_i) && $stable(awprot_i), clk_i, rst_ni)
  `HWK_ASSERT(axi_w_stable, wvalid_i && !wready_o |=> wvalid_i && $stable(wdata_i)
              && $stable(wstrb_i) && $stable(wlast_i), clk_i, rst_ni)
  `HWK_ASSERT(axi_wlast_beat8, wvalid_i |-> (wlast_i == (w_beat == 7)), clk_i, rst_ni)
  `HWK_ASSERT(axi_no_4k_cross, awvalid_i |-> ({1'b0, awaddr_i[11:0]} + ({5'd0, awlen_i} + 13'd1)
              * 13'd8 <= 13'd4096), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(axi_awvalid_known, awvalid_i, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(axi_wvalid_known, wvalid_i, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(axi_bready_known, bready_i, clk_i, rst_ni)
endmodule
