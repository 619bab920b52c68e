`include "hwk_assert.svh"

module hwk_sp_capture
  import hwk_pkg::*;
  import hwk_sp_pkg::*;
(
    input  logic             clk_sample_i,
    input  logic             rst_sample_ni,
    input  logic       [3:0] l1_i_i,
    input  logic       [3:0] l1_q_i,
    input  logic       [3:0] l2_i_i,
    input  logic       [3:0] l2_q_i,
    input  logic             clk_core_i,
    input  logic             rst_core_ni,
    output logic             pair_valid_o,
    output band_pair_t       pair_o,
    output logic             loss_o,
    output logic             pair_after_overflow_o
);

  // sample domain resets
  logic rst_sample_n;
  logic rst_fifo_write_n;

  hwk_rst_sync u_sample_rst_sync (
      .clk_i (clk_sample_i),
      .rst_ni(rst_sample_ni),
      .rst_no(rst_sample_n)
  );

  // the fifo write side is reset from the core reset, not the sample reset, so
  // both pointers restart together and a sample reset leaves them consistent
  hwk_rst_sync u_fifo_rst_sync (
      .clk_i (clk_sample_i),
      .rst_ni(rst_core_ni),
      .rst_no(rst_fifo_write_n)
  );

  // Pairs written after a sample reset asserts carry a discard tag and are
  // dropped on the core side, because the write pointers see the reset only
  // through synchronizers and must not take it asynchronously.
  typedef struct packed {
    logic        discard;
    fifo_entry_t entry;
  } l1_entry_t;

  // capture
  sample_t     l1_q;
  sample_t     l2_q;
  logic        sample_up_q;
  logic        sample_run;
  logic        write_up_q;
  logic        dropped_q;
  logic        write_valid;
  logic        l1_write_ready;
  logic        l2_write_ready;
  logic        overflow;
  l1_entry_t   l1_write;
  fifo_entry_t l2_write;

  always_ff @(posedge clk_sample_i) begin
    l1_q <= '{i: sample_code_t'(l1_i_i), q: sample_code_t'(l1_q_i)};
    l2_q <= '{i: sample_code_t'(l2_i_i), q: sample_code_t'(l2_q_i)};
  end

  always_ff @(posedge clk_sample_i or negedge rst_sample_n) begin
    if (!rst_sample_n) begin
      sample_up_q <= 1'b0;
    end else begin
      sample_up_q <= 1'b1;
    end
  end

  hwk_sync2 u_sample_run_sync (
      .clk_i (clk_sample_i),
      .rst_ni(rst_fifo_write_n),
      .d_i   (sample_up_q),
      .q_o   (sample_run)
  );

  always_ff @(posedge clk_sample_i or negedge rst_fifo_write_n) begin
    if (!rst_fifo_write_n) begin
      write_up_q <= 1'b0;
    end else begin
      write_up_q <= 1'b1;
    end
  end

  assign write_valid = sample_run && write_up_q;
  assign overflow = write_valid && !l1_write_ready;
  assign l1_write = '{discard: !sample_up_q, entry: '{lost: dropped_q, sample : l1_q}};
  assign l2_write = '{lost: dropped_q, sample : l2_q};

  // drop flag rides on the next pair that fits
  always_ff @(posedge clk_sample_i or negedge rst_fifo_write_n) begin
    if (!rst_fifo_write_n) begin
      dropped_q <= 1'b0;
    end else if (overflow) begin
      dropped_q <= 1'b1;
    end else if (write_valid && sample_up_q) begin
      dropped_q <= 1'b0;
    end
  end

  // band fifos in lockstep
  logic        l1_read_valid;
  logic        l2_read_valid;
  logic        read_ready;
  l1_entry_t   l1_read;
  fifo_entry_t l2_read;
  logic        read_keep;

  hwk_fifo_async #(
      .Width    ($bits(l1_entry_t)),
      .DepthLog2(FifoDepthLog2)
  ) u_l1_fifo (
      .wr_clk_i  (clk_sample_i),
      .wr_rst_ni (rst_fifo_write_n),
      .wr_valid_i(write_valid),
      .wr_ready_o(l1_write_ready),
      .wr_data_i (l1_write),
      .rd_clk_i  (clk_core_i),
      .rd_rst_ni (rst_core_ni),
      .rd_valid_o(l1_read_valid),
      .rd_ready_i(read_ready),
      .rd_data_o (l1_read)
  );

  hwk_fifo_async #(
      .Width    ($bits(fifo_entry_t)),
      .DepthLog2(FifoDepthLog2)
  ) u_l2_fifo (
      .wr_clk_i  (clk_sample_i),
      .wr_rst_ni (rst_fifo_write_n),
      .wr_valid_i(write_valid),
      .wr_ready_o(l2_write_ready),
      .wr_data_i (l2_write),
      .rd_clk_i  (clk_core_i),
      .rd_rst_ni (rst_core_ni),
      .rd_valid_o(l2_read_valid),
      .rd_ready_i(read_ready),
      .rd_data_o (l2_read)
  );

  // sample reset seen from the core
  logic sample_up_core;
  logic sample_up_core_q;
  logic started_q;

  hwk_sync2 u_sample_up_sync (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .d_i   (sample_up_q),
      .q_o   (sample_up_core)
  );

  assign read_ready = 1'b1;
  assign read_keep = l1_read_valid && !l1_read.discard;

  // the loss is taken from the falling edge of the synchronized reset, not from the next pair,
  // so the flag is up while the sample reset is still asserted
  assign loss_o = sample_up_core_q && !sample_up_core && started_q;

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin
    if (!rst_core_ni) begin
      sample_up_core_q <= 1'b0;
      started_q <= 1'b0;
      pair_valid_o <= 1'b0;
      pair_o <= '0;
      pair_after_overflow_o <= 1'b0;
    end else begin
      sample_up_core_q <= sample_up_core;
      pair_valid_o <= read_keep;
      pair_after_overflow_o <= 1'b0;
      if (read_keep) begin
        started_q <= 1'b1;
        pair_o <= '{l1: l1_read.entry.sample, l2: l2_read.sample};
        pair_after_overflow_o <= l1_read.entry.lost;
      end
    end
  end

  `HWK_ASSERT(write_lockstep_a, l1_write_ready == l2_write_ready, clk_sample_i, rst_fifo_write_n)
  `HWK_ASSERT(
      read_lockstep_a,
      (l1_read_valid == l2_read_valid) && (!l1_read_valid || l1_read.entry.lost == l2_read.lost),
      clk_core_i, rst_core_ni)
  `HWK_ASSERT_KNOWN(pair_valid_known_a, pair_valid_o, clk_core_i, rst_core_ni)
  `HWK_ASSERT(loss_pulse_a, loss_o |=> !loss_o, clk_core_i, rst_core_ni)

endmodule
