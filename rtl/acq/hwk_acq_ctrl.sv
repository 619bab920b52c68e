`include "hwk_assert.svh"

module hwk_acq_ctrl
  import hwk_pkg::*;
  import hwk_code_pkg::*;
  import hwk_acq_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  acq_request_t                req_i,
    input  lfsr_state_t                 poly_i,
    input  logic                        setup_done_i,
    input  cm_window_t                  window_i,
    output logic                        busy_o,
    output logic                        busy_next_o,
    output prn_t                        prn_o,
    output carr_rate_t                  first_rate_o,
    output logic                        done_o,
    output logic                        error_record_o,
    output logic                        snap_rd_valid_o,
    output snap_rd_req_t                snap_rd_req_o,
    input  logic                        snap_data_valid_i,
    output logic                        issue_valid_o,
    output fft_meta_t                   issue_meta_o,
    output logic                        issue_code_o,
    output logic         [FftLanes-1:0] issue_chips_o,
    output logic         [FftLanes-1:0] issue_zero_o,
    output phase_frac_t  [FftLanes-1:0] issue_phase_o,
    input  logic                        inv_done_i,
    input  logic                        rec_valid_i
);

  localparam int unsigned CodeFracW = 11;
  localparam int unsigned GenCountW = 10;
  localparam int unsigned CodeStep = FftLanes * CaLength - FftPoints;
  localparam int unsigned SegmentShift = $clog2(CmSegmentSamples);
  // The fifo takes no push while full, even with a pop in the same cycle, so it holds one entry
  // more than the four words in flight and the two registers that may be added on the way.
  localparam int unsigned IssueDepth = 7;

  typedef enum logic [3:0] {
    MainIdle,
    MainSetup,
    MainError,
    MainInit,
    MainNextPrn,
    MainCode,
    MainFeed,
    MainWait,
    MainFinish
  } main_state_e;

  typedef enum logic [2:0] {
    GenIdle,
    GenFind,
    GenLoad,
    GenRun,
    GenPrep,
    GenReady,
    GenNone
  } gen_state_e;

  main_state_e main_q, main_d;
  gen_state_e gen_q, gen_d;

  // generator side
  prn_t                        find_prn_q;
  prn_t                        gen_prn_q;
  logic        [GenCountW-1:0] gen_count_q;
  logic        [CodeFracW-1:0] code_frac_q;
  logic                        gen_start;
  logic                        gen_load;
  logic                        gen_step;
  logic                        gen_chip;
  gold_state_t                 gen_g1;
  gold_state_t                 gen_g2;
  logic                        code_move;
  gold_state_t                 code_g1;
  gold_state_t                 code_g2;

  // sequencing
  prn_t                        prn_q;
  bin_t                        bin_q;
  ms_t                         ms_q;
  word_index_t                 word_q;
  logic        [          2:0] group_fed_q;
  logic        [          2:0] group_done_q;
  logic        [       PrnW:0] prns_started_q;
  logic        [       PrnW:0] records_q;
  logic        [     BinW-1:0] init_count_q;
  carr_rate_t                  first_rate_q;
  carr_rate_t                  rate_q;
  carr_rate_t                  rate3_q;
  carr_rate_t                  next_rate_q;
  carr_rate_t                  next_rate3_q;
  phase_frac_t [ FftLanes-1:0] phase_q;
  logic                        word_last;
  logic                        item_last_ms;
  logic                        item_last_bin;
  logic                        group_full;
  logic                        items_done_q;
  logic                        cm;
  logic                        cm_code_q;
  logic                        cm_ready;
  logic                        cm_code_frame;
  logic                        cm_signal_frame;
  phase_frac_t                 segment_phase_q;

  assign word_last = (word_q == word_index_t'(FftWords - 1));
  assign item_last_ms = (ms_q == req_i.ms - 1'b1);
  assign item_last_bin = (bin_q == req_i.bin_count - 1'b1);
  assign cm = req_i.code_cm;
  assign cm_code_frame = cm && (main_q == MainFeed) && cm_code_q;
  assign cm_signal_frame = cm && (main_q == MainFeed) && !cm_code_q;

  // a cm group holds two items, each a code frame and a signal frame
  assign group_full = cm ? (group_fed_q == 3'(GroupFrames / 2 - 1))
                         : (group_fed_q == 3'(GroupFrames - 1));

  // main sequence
  always_comb begin
    main_d = main_q;
    gen_start = 1'b0;
    unique case (main_q)
      MainIdle: begin
        if (start_i) begin
          main_d = req_i.code_cm ? MainSetup : MainInit;
        end
      end
      MainSetup: begin
        if (setup_done_i) begin
          main_d = (window_i.status == StatusSearched) ? MainInit : MainError;
        end
      end
      MainError: begin
        main_d = MainFinish;
      end
      MainInit: begin
        if (init_count_q == '0) begin
          main_d = MainNextPrn;
          gen_start = 1'b1;
        end
      end
      MainNextPrn: begin
        if (gen_q == GenReady) begin
          main_d = cm ? MainFeed : MainCode;
          gen_start = cm;
        end else if (gen_q == GenNone) begin
          main_d = MainFinish;
        end
      end
      MainCode: begin
        if (word_last) begin
          main_d = MainFeed;
          gen_start = 1'b1;
        end
      end
      MainFeed: begin
        if (word_last && !cm_code_q && (group_full || (item_last_ms && item_last_bin))) begin
          main_d = MainWait;
        end
      end
      MainWait: begin
        if (group_done_q == group_fed_q) begin
          main_d = items_done_q ? MainNextPrn : MainFeed;
        end
      end
      MainFinish: begin
        if (records_q == prns_started_q) begin
          main_d = MainIdle;
        end
      end
      default: main_d = MainIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_q <= MainIdle;
    end else begin
      main_q <= main_d;
    end
  end

  assign busy_o = (main_q != MainIdle);
  assign busy_next_o = (main_d != MainIdle);
  assign done_o = (main_q == MainFinish) && (main_d == MainIdle);
  assign error_record_o = (main_q == MainError);
  assign first_rate_o = first_rate_q;

  // prn shown in the status, the first of the mask from the accepted start
  prn_t first_prn;
  prn_t status_prn_q;

  always_comb begin
    first_prn = '0;
    for (int p = NumPrns - 1; p >= 0; p--) begin
      if (req_i.prns[p]) begin
        first_prn = prn_t'(p + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_prn_q <= '0;
    end else if ((main_q == MainIdle) && start_i) begin
      status_prn_q <= first_prn;
    end else if ((main_q == MainNextPrn) && (gen_q == GenReady)) begin
      status_prn_q <= gen_prn_q;
    end
  end

  assign prn_o = status_prn_q;

  // prn search and code generation
  always_comb begin
    gen_d = gen_q;
    gen_load = 1'b0;
    gen_step = 1'b0;
    unique case (gen_q)
      GenIdle, GenReady, GenNone: begin
        if (gen_start) begin
          gen_d = GenFind;
        end
      end
      GenFind: begin
        if (find_prn_q == prn_t'(NumPrns)) begin
          gen_d = GenNone;
        end else if (req_i.prns[find_prn_q[PrnW-2:0]]) begin
          gen_d = cm ? GenPrep : GenLoad;
        end
      end
      GenLoad: begin
        gen_load = 1'b1;
        gen_d = GenRun;
      end
      GenRun: begin
        gen_step = 1'b1;
        if (gen_count_q == GenCountW'(CaLength - 1)) begin
          gen_d = GenReady;
        end
      end
      GenPrep: begin
        if (cm_ready) begin
          gen_d = GenReady;
        end
      end
      default: gen_d = GenIdle;
    endcase
  end

  // The code frame steps the generator through its load port, and a load
  // outside the code frame starts it at chip 0.
  hwk_code_ca_gen u_ca_gen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (gen_load || code_move),
      .load_prn_i(gen_prn_q),
      .load_g1_i (code_move ? code_g1 : '1),
      .load_g2_i (code_move ? code_g2 : '1),
      .step_i    (gen_step),
      .chip_o    (gen_chip),
      .g1_o      (gen_g1),
      .g2_o      (gen_g2)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= GenIdle;
      find_prn_q <= '0;
      gen_prn_q <= prn_t'(1);
      gen_count_q <= '0;
    end else begin
      gen_q <= gen_d;
      if (main_q == MainIdle) begin
        find_prn_q <= '0;
      end else if (gen_q == GenFind && gen_d == GenFind) begin
        find_prn_q <= find_prn_q + 1'b1;
      end else if (gen_q == GenLoad || (gen_q == GenFind && gen_d == GenPrep)) begin
        find_prn_q <= find_prn_q + 1'b1;
      end
      if (gen_q == GenFind) begin
        gen_prn_q <= find_prn_q + 1'b1;
      end
      if (gen_load) begin
        gen_count_q <= '0;
      end else if (gen_step) begin
        gen_count_q <= gen_count_q + 1'b1;
      end
    end
  end

  // code chips, one or two per word while the code frame is fed
  // The load runs the generator through its whole period of 1023 chips, which
  // brings it back to chip 0 for the code frame and keeps the search timing.
  // The frame then advances 1023 chips in all.
  logic [CodeFracW:0] code_sum;
  logic [1:0] code_advance;
  ca_taps_t code_taps;
  gold_state_t [2:0] ahead_g1;
  gold_state_t [2:0] ahead_g2;
  logic [2:0] code_head;

  assign code_sum = {1'b0, code_frac_q} + (CodeFracW + 1)'(CodeStep);
  assign code_advance = code_sum[CodeFracW] ? 2'd2 : 2'd1;
  assign code_move = (main_q == MainCode);
  assign code_taps = ca_taps(gen_prn_q);

  assign ahead_g1[0] = gen_g1;
  assign ahead_g2[0] = gen_g2;
  assign ahead_g1[1] = g1_step(gen_g1);
  assign ahead_g2[1] = g2_step(gen_g2);
  assign ahead_g1[2] = g1_step(ahead_g1[1]);
  assign ahead_g2[2] = g2_step(ahead_g2[1]);
  assign code_head[0] = gen_chip;
  assign code_head[1] = ca_chip(ahead_g1[1][GoldW-1], ahead_g2[1], code_taps);
  assign code_head[2] = ca_chip(ahead_g1[2][GoldW-1], ahead_g2[2], code_taps);

  assign code_g1 = ahead_g1[code_advance];
  assign code_g2 = ahead_g2[code_advance];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_frac_q <= '0;
    end else if (main_q != MainCode) begin
      code_frac_q <= '0;
    end else begin
      code_frac_q <= code_sum[CodeFracW-1:0];
    end
  end

  // chips of the four lanes
  logic [FftLanes-1:0] lane_chips;

  always_comb begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      logic [1:0] chip_offset;
      chip_offset = 2'(((CodeFracW + 2)'(code_frac_q) + (CodeFracW + 2)'(l * CaLength)) >> CodeFracW);
      lane_chips[l] = code_head[chip_offset];
    end
  end

  // cm code frames: the code of the segment, then zeros
  logic cm_restart;
  logic cm_step;
  logic [FftLanes-1:0] cm_chips;
  logic [FftLanes-1:0] cm_zero;

  assign cm_restart = (cm && main_q == MainNextPrn && gen_q == GenReady)
                   || (cm_signal_frame && word_last && item_last_ms);
  assign cm_step = cm_code_frame && (word_q < word_index_t'(CmSegmentWords));

  hwk_acq_cm_code u_cm_code (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .poly_i       (poly_i),
      .chip0_state_i(req_i.cm_state),
      .prepare_i    (setup_done_i && window_i.status == StatusSearched),
      .slot_i       (window_i.slot),
      .frac_i       (window_i.frac),
      .ready_o      (cm_ready),
      .restart_i    (cm_restart),
      .step_i       (cm_step),
      .chips_o      (cm_chips),
      .zero_o       (cm_zero)
  );

  // items, groups and the carrier nco
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prn_q <= '0;
      cm_code_q <= 1'b0;
      segment_phase_q <= '0;
      bin_q <= '0;
      ms_q <= '0;
      word_q <= '0;
      group_fed_q <= '0;
      group_done_q <= '0;
      prns_started_q <= '0;
      records_q <= '0;
      init_count_q <= '0;
      first_rate_q <= '0;
      rate_q <= '0;
      rate3_q <= '0;
      next_rate_q <= '0;
      next_rate3_q <= '0;
      phase_q <= '0;
      items_done_q <= 1'b0;
    end else begin
      unique case (main_q)
        MainIdle: begin
          prns_started_q <= '0;
          records_q <= '0;
          init_count_q <= req_i.bin_count >> 1;
          first_rate_q <= req_i.centre;
        end
        MainSetup: begin
          first_rate_q <= window_i.centre;
        end
        MainError: begin
          prns_started_q <= prns_started_q + 1'b1;
        end
        MainInit: begin
          if (init_count_q != '0) begin
            init_count_q <= init_count_q - 1'b1;
            first_rate_q <= first_rate_q - req_i.step;
          end
        end
        MainNextPrn: begin
          bin_q <= '0;
          ms_q <= '0;
          group_fed_q <= '0;
          group_done_q <= '0;
          rate_q <= first_rate_q;
          items_done_q <= 1'b0;
          cm_code_q <= cm;
          segment_phase_q <= '0;
          if (gen_q == GenReady) begin
            prn_q <= gen_prn_q;
            prns_started_q <= prns_started_q + 1'b1;
          end
        end
        MainCode: begin
          rate3_q <= rate_q + (rate_q <<< 1);
          if (word_last) begin
            phase_q[0] <= '0;
            phase_q[1] <= rate_q;
            phase_q[2] <= rate_q <<< 1;
            phase_q[3] <= rate3_q;
          end
        end
        MainFeed: begin
          next_rate_q <= rate_q + req_i.step;
          next_rate3_q <= next_rate_q + (next_rate_q <<< 1);
          rate3_q <= rate_q + (rate_q <<< 1);
          for (int unsigned l = 0; l < FftLanes; l++) begin
            phase_q[l] <= phase_q[l] + (rate_q <<< 2);
          end
          if (word_last && cm_code_q) begin
            cm_code_q  <= 1'b0;
            phase_q[0] <= segment_phase_q;
            phase_q[1] <= segment_phase_q + rate_q;
            phase_q[2] <= segment_phase_q + (rate_q <<< 1);
            phase_q[3] <= segment_phase_q + rate3_q;
          end
          if (word_last && cm_signal_frame) begin
            cm_code_q <= 1'b1;
            segment_phase_q <= item_last_ms ? '0 : segment_phase_q + (rate_q <<< SegmentShift);
          end
          if (word_last && !cm_code_q) begin
            group_fed_q  <= group_fed_q + 1'b1;
            items_done_q <= item_last_ms && item_last_bin;
            if (item_last_ms) begin
              ms_q <= '0;
              bin_q <= item_last_bin ? '0 : bin_q + 1'b1;
              rate_q <= next_rate_q;
              phase_q[0] <= '0;
              phase_q[1] <= next_rate_q;
              phase_q[2] <= next_rate_q <<< 1;
              phase_q[3] <= next_rate3_q;
            end else begin
              ms_q <= ms_q + 1'b1;
            end
          end
        end
        MainWait: begin
          if (main_d != MainWait) begin
            group_fed_q  <= '0;
            group_done_q <= '0;
          end
        end
        default: ;
      endcase

      if (main_q == MainCode || main_q == MainFeed) begin
        word_q <= word_q + 1'b1;
      end else begin
        word_q <= '0;
      end

      if (inv_done_i && main_q != MainNextPrn) begin
        group_done_q <= group_done_q + 1'b1;
      end

      if (rec_valid_i) begin
        records_q <= records_q + 1'b1;
      end
    end
  end

  // issue: snapshot read and the side band that meets its data
  // Every issued word reads the snapshot, code frames included, so the returned valid pops the
  // side band in issue order whatever the read latency is. A code frame ignores its data.
  typedef struct packed {
    fft_meta_t                  meta;
    logic                       code;
    logic [FftLanes-1:0]        chips;
    logic [FftLanes-1:0]        zero;
    phase_frac_t [FftLanes-1:0] phase;
  } issue_t;

  logic issue_valid;
  issue_t issue;
  logic issue_ready;
  logic issue_held;
  logic [$clog2(IssueDepth+1)-1:0] issue_count;
  issue_t issue_head;
  snap_rd_req_t snap_rd_req;
  acq_tag_t issue_tag;

  always_comb begin
    issue_tag = '0;
    if (main_q == MainCode) begin
      issue_tag.code = 1'b1;
      issue_tag.first_ms = 1'b1;
      issue_tag.bin = prn_q;
    end else if (cm_code_frame) begin
      issue_tag.code = 1'b1;
      issue_tag.first_ms = (ms_q == '0) && (bin_q == '0);
      issue_tag.bin = prn_q;
    end else begin
      issue_tag.first_ms = (ms_q == '0);
      issue_tag.last_ms = item_last_ms;
      issue_tag.bin = bin_q;
    end
    issue_valid = (main_q == MainCode) || (main_q == MainFeed);
    issue.meta  = '{inverse: 1'b0, tag: issue_tag};
    issue.code  = (main_q == MainCode) || cm_code_frame;
    issue.chips = cm ? cm_chips : lane_chips;
    issue.zero  = cm_step ? cm_zero : {FftLanes{cm_code_frame}};
    issue.phase = phase_q;
  end

  hwk_fifo_sync #(
      .Width($bits(issue_t)),
      .Depth(IssueDepth)
  ) u_issue_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_valid),
      .in_ready_o (issue_ready),
      .in_data_i  (issue),
      .out_valid_o(issue_held),
      .out_ready_i(snap_data_valid_i),
      .out_data_o (issue_head),
      .count_o    (issue_count)
  );

  assign snap_rd_req = '{
          band: req_i.band,
          addr:
          cm
          ?
          (snap_addr_t'(ms_q) << $clog2(CmSegmentWords)) + snap_addr_t'(word_q)
          : {
          ms_q
          ,
          word_q
          }
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_rd_valid_o <= 1'b0;
      snap_rd_req_o   <= '0;
    end else begin
      snap_rd_valid_o <= issue_valid;
      snap_rd_req_o   <= snap_rd_req;
    end
  end

  assign issue_valid_o = snap_data_valid_i;
  assign issue_meta_o  = issue_head.meta;
  assign issue_code_o  = issue_head.code;
  assign issue_chips_o = issue_head.chips;
  assign issue_zero_o  = issue_head.zero;
  assign issue_phase_o = issue_head.phase;

  `HWK_ASSERT(issue_no_overflow_a, issue_valid |-> issue_ready, clk_i, rst_ni)
  `HWK_ASSERT(issue_no_empty_pop_a, snap_data_valid_i |-> issue_held, clk_i, rst_ni)
  `HWK_ASSERT(issue_empty_when_idle_a, main_q == MainIdle |-> issue_count == '0, clk_i, rst_ni)
  `HWK_ASSERT(group_done_bounded_a, main_q == MainWait |-> group_done_q <= group_fed_q, clk_i,
              rst_ni)
  `HWK_ASSERT(code_ready_before_feed_a, main_q == MainCode |-> gen_q != GenRun, clk_i, rst_ni)
  `HWK_ASSERT(code_owns_gen_a, code_move |-> !gen_load && !gen_step, clk_i, rst_ni)
  `HWK_ASSERT(code_from_chip0_a,
              main_q != MainCode && main_d == MainCode |-> gen_g1 == '1 && gen_g2 == '1, clk_i,
              rst_ni)
  `HWK_ASSERT(code_whole_period_a, code_move && word_last |-> code_g1 == '1 && code_g2 == '1,
              clk_i, rst_ni)
  `HWK_ASSERT(cm_one_prn_a, main_q == MainSetup |-> $onehot(req_i.prns), clk_i, rst_ni)
  `HWK_ASSERT(cm_code_ready_a, cm_code_frame |-> cm_ready, clk_i, rst_ni)
  `HWK_ASSERT(records_bounded_a, records_q <= prns_started_q, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(state_known_a, {main_q, gen_q}, clk_i, rst_ni)

endmodule
