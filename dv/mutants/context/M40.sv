module context_m40
  import hwk_pkg::*;
  import hwk_acq_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input reg_req_t                          reg_req_i,
    input reg_rsp_t                          snap_reg_rsp_i,
    input logic          [              1:0] snap_ready_i,
    input logic                              busy_i,
    input prn_t                              prn_i,
    input logic                              done_i,
    input logic                              rec_valid_i,
    input record_t                           rec_i,
    input logic                              latch_valid_i,
    input latch_t                            latch_i,
    input logic                              release_i,
    input logic                              capturing_i,
    input sample_index_t                     start_i,
    input logic                              cm_rd_valid_i,
    input channel_t                          cm_rd_chan_i
);

  // the latch store is the only driver of the register block's read answer in hwk_acq_top
  logic     [NumL1Channels-1:0] held;
  logic                         rd_valid;
  channel_t                     rd_chan;
  logic                         rd_done;
  latch_t                       rd_data;
  logic                         cm_rd_done;

  hwk_acq_latch u_latch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .latch_valid_i(latch_valid_i),
      .latch_i      (latch_i),
      .release_i    (release_i),
      .capturing_i  (capturing_i),
      .start_i      (start_i),
      .rd_valid_i   (rd_valid),
      .rd_chan_i    (rd_chan),
      .rd_done_o    (rd_done),
      .rd_data_o    (rd_data),
      .cm_rd_valid_i(cm_rd_valid_i),
      .cm_rd_chan_i (cm_rd_chan_i),
      .cm_rd_done_o (cm_rd_done),
      .held_o       (held)
  );

  typedef struct packed {
    reg_rsp_t     reg_rsp;
    reg_req_t     snap_reg_req;
    logic         latch_rd_valid;
    channel_t     latch_rd_chan;
    logic         start;
    acq_request_t req;
    logic [31:0]  count;
  } side_t;

  side_t gold;
  side_t gate;

  hwk_acq_regs u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (gold.reg_rsp),
      .snap_reg_req_o  (gold.snap_reg_req),
      .snap_reg_rsp_i  (snap_reg_rsp_i),
      .snap_ready_i    (snap_ready_i),
      .busy_i          (busy_i),
      .prn_i           (prn_i),
      .done_i          (done_i),
      .rec_valid_i     (rec_valid_i),
      .rec_i           (rec_i),
      .latch_held_i    (held),
      .latch_rd_valid_o(gold.latch_rd_valid),
      .latch_rd_chan_o (gold.latch_rd_chan),
      .latch_rd_done_i (rd_done),
      .latch_rd_data_i (rd_data),
      .start_o         (gold.start),
      .req_o           (gold.req),
      .count_o         (gold.count)
  );

  hwk_acq_regs_gate u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (gate.reg_rsp),
      .snap_reg_req_o  (gate.snap_reg_req),
      .snap_reg_rsp_i  (snap_reg_rsp_i),
      .snap_ready_i    (snap_ready_i),
      .busy_i          (busy_i),
      .prn_i           (prn_i),
      .done_i          (done_i),
      .rec_valid_i     (rec_valid_i),
      .rec_i           (rec_i),
      .latch_held_i    (held),
      .latch_rd_valid_o(gate.latch_rd_valid),
      .latch_rd_chan_o (gate.latch_rd_chan),
      .latch_rd_done_i (rd_done),
      .latch_rd_data_i (rd_data),
      .start_o         (gate.start),
      .req_o           (gate.req),
      .count_o         (gate.count)
  );

  assign rd_valid = gold.latch_rd_valid;
  assign rd_chan  = gold.latch_rd_chan;

  // reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_ni);
    assume (!cm_rd_valid_i || (32'(cm_rd_chan_i) < NumL1Channels));
    if (rst_ni) begin
      assert (gold == gate);

      // the wait flags differ only until the first read of the store
      assert ((u_gold.count_q == u_gate.count_q)
              && (u_gold.cycles_q == u_gate.cycles_q)
              && (u_gold.cycles_run_q == u_gate.cycles_run_q)
              && (u_gold.latch_word_q == u_gate.latch_word_q) && (u_gold.req_q == u_gate.req_q)
              && (u_gold.result_q == u_gate.result_q)
              && (u_gold.rsp_error_q == u_gate.rsp_error_q)
              && (u_gold.rsp_rdata_q == u_gate.rsp_rdata_q)
              && (u_gold.rsp_valid_q == u_gate.rsp_valid_q));
      assert ((u_gold.latch_wait_q == u_gate.latch_wait_q)
              || (!u_latch.read_pending_q && !u_latch.read_issued_q));

      // store addresses
      assert ((32'(u_latch.read_chan_q) < NumL1Channels) && (32'(u_latch.cm_chan_q) < NumL1Channels)
              && (32'(u_latch.issued_chan_q) < NumL1Channels));
    end
  end

endmodule
