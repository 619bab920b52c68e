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
  // Both bands share one entry, so a single pointer pair crosses and the
  // bands cannot settle on different core edges. Lost marks the first pair
  // after a dropped one.
  typedef struct packed {
    logic       discard;
    logic       lost;
    band_pair_t pair;
  } pair_entry_t;

  // capture
  sample_t     l1_q;
  sample_t     l2_q;
  logic        sample_up_q;
  logic        sample_run;
  logic        write_up_q;
  logic        dropped_q;
  logic        write_valid;
  logic        write_ready;
  logic        overflow;
  pair_entry_t write_entry;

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
  assign overflow = write_valid && !write_ready;
  assign write_entry = '{discard: !sample_up_q, lost: dropped_q, pair: '{l1: l1_q, l2: l2_q}};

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

  // pair fifo
  logic        read_valid;
  logic        read_ready;
  pair_entry_t read_entry;
  logic        read_keep;

  hwk_fifo_async #(
      .Width    ($bits(pair_entry_t)),
      .DepthLog2(FifoDepthLog2)
  ) u_pair_fifo (
      .wr_clk_i  (clk_sample_i),
      .wr_rst_ni (rst_fifo_write_n),
      .wr_valid_i(write_valid),
      .wr_ready_o(write_ready),
      .wr_data_i (write_entry),
      .rd_clk_i  (clk_core_i),
      .rd_rst_ni (rst_core_ni),
      .rd_valid_o(read_valid),
      .rd_ready_i(read_ready),
      .rd_data_o (read_entry)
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
  assign read_keep = read_valid && !read_entry.discard;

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
        pair_o <= read_entry.pair;
        pair_after_overflow_o <= read_entry.lost;
      end
    end
  end

  // a refused pair always leaves the lost mark for the next pair written
  `HWK_ASSERT(overflow_marks_next_a, overflow |=> dropped_q, clk_sample_i, rst_fifo_write_n)
  `HWK_ASSERT_KNOWN(pair_valid_known_a, pair_valid_o, clk_core_i, rst_core_ni)
  `HWK_ASSERT(loss_pulse_a, loss_o |=> !loss_o, clk_core_i, rst_core_ni)

endmodule
