`include "hwk_assert.svh"

module hwk_corr_top
  import hwk_pkg::*;
  import hwk_corr_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  lfsr_state_t             lfsr_poly_i,
    input  lfsr_state_t [LfsrW-1:0] jump_row_i,
    input  logic                    visit_valid_i,
    output logic                    visit_ready_o,
    input  visit_t                  visit_i,
    output logic                    ring_req_valid_o,
    input  logic                    ring_req_ready_i,
    output ring_req_t               ring_req_o,
    input  logic                    ring_valid_i,
    input  sample_duo_t             ring_data_i,
    output logic                    wb_valid_o,
    input  logic                    wb_ready_i,
    output writeback_t              wb_o,
    output logic                    be_valid_o,
    input  logic                    be_ready_i,
    output be_entry_t               be_entry_o,
    output acc_t                    be_acc_o,
    output logic                    latch_valid_o,
    output latch_t                  latch_o
);

  // setup to nco
  visit_param_t                                                setup_param;
  run_state_t                                                  setup_state;

  // nco to datapath and merge
  logic                                                        lane_valid;
  logic                                                        lane_first;
  logic                                                        lane_last;
  sample_duo_t                                                 lane_duo;
  logic         [NumLanes-1:0][        7:0]                    lane_index;
  arm_replica_t [NumLanes-1:0]                                 lane_replica;
  logic         [NumLanes-1:0]                                 lane_after;
  logic                                                        end_valid;
  visit_end_t                                                  visit_end;

  // datapath to merge
  logic                                                        sums_valid;
  part_t        [         1:0][NumArms-1:0][NumSlots-1:0][1:0] sums;

  // queue room back to the request side
  logic         [         1:0]                                 entry_free;
  logic         [         1:0]                                 acc_free;
  logic                                                        wb_free;
  logic                                                        marker_done;

  hwk_corr_front u_front (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lfsr_poly_i     (lfsr_poly_i),
      .jump_row_i      (jump_row_i),
      .visit_valid_i   (visit_valid_i),
      .visit_ready_o   (visit_ready_o),
      .visit_i         (visit_i),
      .ring_req_valid_o(ring_req_valid_o),
      .ring_req_ready_i(ring_req_ready_i),
      .ring_req_o      (ring_req_o),
      .ring_valid_i    (ring_valid_i),
      .entry_free_i    (entry_free),
      .acc_free_i      (acc_free),
      .wb_free_i       (wb_free),
      .marker_done_i   (marker_done),
      .param_o         (setup_param),
      .state_o         (setup_state)
  );

  hwk_corr_nco u_nco (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lfsr_poly_i   (lfsr_poly_i),
      .beat_i        (ring_valid_i),
      .duo_i         (ring_data_i),
      .setup_param_i (setup_param),
      .setup_state_i (setup_state),
      .lane_valid_o  (lane_valid),
      .lane_first_o  (lane_first),
      .lane_last_o   (lane_last),
      .lane_duo_o    (lane_duo),
      .lane_index_o  (lane_index),
      .lane_replica_o(lane_replica),
      .lane_after_o  (lane_after),
      .end_valid_o   (end_valid),
      .end_o         (visit_end),
      .latch_valid_o (latch_valid_o),
      .latch_o       (latch_o)
  );

  hwk_corr_datapath u_datapath (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lane_valid_i  (lane_valid),
      .lane_first_i  (lane_first),
      .lane_last_i   (lane_last),
      .lane_duo_i    (lane_duo),
      .lane_index_i  (lane_index),
      .lane_replica_i(lane_replica),
      .lane_after_i  (lane_after),
      .sums_valid_o  (sums_valid),
      .sums_o        (sums)
  );

  hwk_corr_merge u_merge (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .visit_valid_i   (visit_valid_i),
      .visit_ready_i   (visit_ready_o),
      .visit_i         (visit_i),
      .ring_req_valid_i(ring_req_valid_o),
      .ring_req_ready_i(ring_req_ready_i),
      .end_i           (visit_end),
      .sums_valid_i    (sums_valid),
      .sums_i          (sums),
      .wb_valid_o      (wb_valid_o),
      .wb_ready_i      (wb_ready_i),
      .wb_o            (wb_o),
      .be_valid_o      (be_valid_o),
      .be_ready_i      (be_ready_i),
      .be_entry_o      (be_entry_o),
      .be_acc_o        (be_acc_o),
      .entry_free_o    (entry_free),
      .acc_free_o      (acc_free),
      .wb_free_o       (wb_free),
      .marker_done_o   (marker_done)
  );

  `HWK_ASSERT(end_before_sums_a, sums_valid |-> $past(end_valid, 9), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(latch_valid_known_a, latch_valid_o, clk_i, rst_ni)

endmodule
