module hwk_cov_regs
  import hwk_pkg::*;
  import hwk_regs_pkg::*;
  import hwk_env_regs_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         aw_take_i,
    input logic                         ar_take_i,
    input logic                         done_i,
    input logic                         done_error_i,
    input access_kind_e                 kind_i,
    input reg_target_e                  target_i,
    input logic                         write_i,
    input logic         [RegAddrW-1:0] addr_i,
    input irq_vec_t                     irq_events_i,
    input logic                         irq_i
);

  logic target_done;
  logic write_ok;
  logic write_err;
  logic read_ok;
  logic read_err;

  assign target_done = done_i && (kind_i == KindTarget);
  assign write_ok    = done_i && write_i && !done_error_i;
  assign write_err   = done_i && write_i && done_error_i;
  assign read_ok     = done_i && !write_i && !done_error_i;
  assign read_err    = done_i && !write_i && done_error_i;

  // answers by target
  local_read: cover property (@(posedge clk_i) read_ok && (kind_i == KindLocal));
  local_write: cover property (@(posedge clk_i) write_ok && (kind_i == KindLocal));
  local_write_slverr: cover property (@(posedge clk_i) write_err && (kind_i == KindLocal));
  unmapped_read_slverr: cover property (@(posedge clk_i) read_err && (kind_i == KindError));
  unmapped_write_slverr: cover property (@(posedge clk_i) write_err && (kind_i == KindError));
  sched_write_slverr: cover property (@(posedge clk_i) write_err && target_done && (target_i == RegSched));
  sched_read_slverr: cover property (@(posedge clk_i) read_err && target_done && (target_i == RegSched));
  sp_write_slverr: cover property (@(posedge clk_i) write_err && target_done && (target_i == RegSp));
  sp_read_slverr: cover property (@(posedge clk_i) read_err && target_done && (target_i == RegSp));
  meas_write_slverr: cover property (@(posedge clk_i) write_err && target_done && (target_i == RegMeas));
  meas_read_slverr: cover property (@(posedge clk_i) read_err && target_done && (target_i == RegMeas));
  dma_write_slverr: cover property (@(posedge clk_i) write_err && target_done && (target_i == RegDma));
  dma_read_slverr: cover property (@(posedge clk_i) read_err && target_done && (target_i == RegDma));
  be_write_slverr: cover property (@(posedge clk_i) write_err && target_done && (target_i == RegBe));
  be_read_slverr: cover property (@(posedge clk_i) read_err && target_done && (target_i == RegBe));
  acq_write_slverr: cover property (@(posedge clk_i) write_err && target_done && (target_i == RegAcq));
  acq_read_slverr: cover property (@(posedge clk_i) read_err && target_done && (target_i == RegAcq));

  // refusals with their own rule
  commit_slverr: cover property (@(posedge clk_i) write_err && (addr_i == RegStgCommit));
  epoch_start_slverr: cover property (@(posedge clk_i) write_err && (addr_i == RegEpochStartHi));
  meas_ring_ctrl_slverr: cover property (@(posedge clk_i) write_err && (addr_i == RegMeasCtrl));
  acq_ring_ctrl_slverr: cover property (@(posedge clk_i) write_err && (addr_i == RegAcqCtrl));
  ring_index_slverr: cover property (@(posedge clk_i) write_err &&
      (addr_i inside {RegMeasWr, RegMeasDrops, RegAcqWr, RegAcqDrops}));
  snap_start_slverr: cover property (@(posedge clk_i) write_err && (addr_i == RegSnapStartHi));
  snap_release_slverr: cover property (@(posedge clk_i) write_err && (addr_i == RegSnapRelease));
  acq_start_slverr: cover property (@(posedge clk_i) write_err && (addr_i == RegAcqStart));
  acq_field_slverr: cover property (@(posedge clk_i) write_err &&
      (addr_i inside {[RegAcqMode : RegAcqShift], [RegAcqCmWindow : RegAcqCmState]}));
  acq_unlisted_slverr: cover property (@(posedge clk_i) done_error_i &&
      ((addr_i > RegSnapL2StartHi && addr_i < RegAcqStart) || (addr_i >= 16'h1700 &&
      addr_i < RegRecordView)));
  chan_field_slverr: cover property (@(posedge clk_i) write_err &&
      (addr_i inside {[RegStgMode : RegStgClReset]}));

  // a write and a read taken together
  write_and_read_together: cover property (@(posedge clk_i) aw_take_i && ar_take_i);

  // interrupt causes
  irq_overrun: cover property (@(posedge clk_i) irq_events_i[IrqOverrun]);
  irq_sample_loss: cover property (@(posedge clk_i) irq_events_i[IrqSampleLoss]);
  irq_fifo_overflow: cover property (@(posedge clk_i) irq_events_i[IrqFifoOverflow]);
  irq_commit_refused: cover property (@(posedge clk_i) irq_events_i[IrqCommitRefused]);
  irq_epoch: cover property (@(posedge clk_i) irq_events_i[IrqEpoch]);
  irq_meas_drop: cover property (@(posedge clk_i) irq_events_i[IrqMeasDrop]);
  irq_acq_drop: cover property (@(posedge clk_i) irq_events_i[IrqAcqDrop]);
  irq_meas_dma_err: cover property (@(posedge clk_i) irq_events_i[IrqMeasDmaErr]);
  irq_acq_dma_err: cover property (@(posedge clk_i) irq_events_i[IrqAcqDmaErr]);
  irq_acq_done: cover property (@(posedge clk_i) irq_events_i[IrqAcqDone]);
  irq_slip: cover property (@(posedge clk_i) irq_events_i[IrqSlip]);
  irq_line: cover property (@(posedge clk_i) $rose(irq_i));

endmodule

bind hwk_regs_top hwk_cov_regs u_cov_regs (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .aw_take_i   (aw_take),
    .ar_take_i   (ar_take),
    .done_i      (done),
    .done_error_i(done_error),
    .kind_i      (kind_q),
    .target_i    (target_q),
    .write_i     (write_q),
    .addr_i      (addr_q),
    .irq_events_i(irq_events_i),
    .irq_i       (irq_o)
);
