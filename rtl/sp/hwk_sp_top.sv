`include "hwk_assert.svh"

module hwk_sp_top
  import hwk_pkg::*;
  import hwk_sp_pkg::*;
(
    input  logic                clk_sample_i,
    input  logic                rst_sample_ni,
    input  logic          [3:0] l1_i_i,
    input  logic          [3:0] l1_q_i,
    input  logic          [3:0] l2_i_i,
    input  logic          [3:0] l2_q_i,
    input  logic                clk_core_i,
    input  logic                rst_core_ni,
    output sample_index_t       sample_index_o,
    output logic                stream_valid_o,
    output band_pair_t          stream_o,
    input  logic                ring_req_valid_i,
    output logic                ring_req_ready_o,
    input  ring_req_t           ring_req_i,
    output logic                ring_valid_o,
    output sample_duo_t         ring_data_o,
    output logic                sample_loss_o,
    output logic                irq_sample_loss_o,
    output logic                irq_fifo_overflow_o,
    input  reg_req_t            reg_req_i,
    output reg_rsp_t            reg_rsp_o
);

  // reset entry
  logic rst_core_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .rst_no(rst_core_n)
  );

  logic       pair_valid;
  band_pair_t pair;
  logic       reset_loss;
  logic       pair_after_overflow;

  hwk_sp_capture u_capture (
      .clk_sample_i         (clk_sample_i),
      .rst_sample_ni        (rst_sample_ni),
      .l1_i_i               (l1_i_i),
      .l1_q_i               (l1_q_i),
      .l2_i_i               (l2_i_i),
      .l2_q_i               (l2_q_i),
      .clk_core_i           (clk_core_i),
      .rst_core_ni          (rst_core_n),
      .pair_valid_o         (pair_valid),
      .pair_o               (pair),
      .loss_o               (reset_loss),
      .pair_after_overflow_o(pair_after_overflow)
  );

  hwk_sp_ring u_ring (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_n),
      .pair_valid_i    (pair_valid),
      .pair_i          (pair),
      .sample_index_o  (sample_index_o),
      .ring_req_valid_i(ring_req_valid_i),
      .ring_req_ready_o(ring_req_ready_o),
      .ring_req_i      (ring_req_i),
      .ring_valid_o    (ring_valid_o),
      .ring_data_o     (ring_data_o)
  );

  // pair stream, aligned with the ring's index output
  logic       stream_valid_q;
  band_pair_t stream_q;

  always_ff @(posedge clk_core_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      stream_valid_q <= 1'b0;
      stream_q <= '0;
    end else begin
      stream_valid_q <= pair_valid;
      if (pair_valid) begin
        stream_q <= pair;
      end
    end
  end

  assign stream_valid_o = stream_valid_q;
  assign stream_o = stream_q;

  // histograms and registers
  logic                       hist_enable;
  logic       [  WindowW-1:0] hist_window;
  logic       [BinIndexW-1:0] view_bin;
  bin_count_t                 view_count;
  logic       [         31:0] hist_seq;
  logic                       loss_event;
  logic                       overflow_event;

  hwk_sp_hist u_hist (
      .clk_i       (clk_core_i),
      .rst_ni      (rst_core_n),
      .pair_valid_i(pair_valid),
      .pair_i      (pair),
      .enable_i    (hist_enable),
      .window_i    (hist_window),
      .view_bin_i  (view_bin),
      .view_count_o(view_count),
      .seq_o       (hist_seq)
  );

  assign loss_event = reset_loss;
  assign overflow_event = pair_valid && pair_after_overflow;

  hwk_sp_regs u_regs (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_n),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .overflow_event_i(overflow_event),
      .loss_event_i    (loss_event),
      .sample_loss_o   (sample_loss_o),
      .hist_enable_o   (hist_enable),
      .hist_window_o   (hist_window),
      .view_bin_o      (view_bin),
      .view_count_i    (view_count),
      .hist_seq_i      (hist_seq)
  );

  always_ff @(posedge clk_core_i or negedge rst_core_n) begin
    if (!rst_core_n) begin
      irq_sample_loss_o   <= 1'b0;
      irq_fifo_overflow_o <= 1'b0;
    end else begin
      irq_sample_loss_o   <= loss_event;
      irq_fifo_overflow_o <= overflow_event;
    end
  end

  `HWK_ASSERT(irq_pulse_a, irq_fifo_overflow_o |=> !irq_fifo_overflow_o || $past(overflow_event),
              clk_core_i, rst_core_ni)

endmodule
