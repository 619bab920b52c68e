`include "hwk_assert.svh"

module hwk_acq_cm_setup
  import hwk_pkg::*;
  import hwk_acq_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  acq_request_t                     req_i,
    input  carr_rate_t                       l1_if_rate_i,
    input  l1_flags_t    [NumL1Channels-1:0] flags_i,
    input  logic         [NumL1Channels-1:0] latch_held_i,
    output logic                             latch_rd_valid_o,
    output channel_t                         latch_rd_chan_o,
    input  logic                             latch_rd_done_i,
    input  latch_t                           latch_rd_data_i,
    output logic                             done_o,
    output cm_window_t                       window_o
);

  localparam int unsigned PosCalcW = CmPosW + 1;
  localparam int unsigned DopplerW = 33;
  localparam int unsigned CentreDivisor = 224;
  localparam int unsigned CentreFactor = 1395;
  localparam int unsigned QuotientW = 26;
  localparam int unsigned FracNumW = 19;
  localparam int unsigned PosNumW = 26;
  localparam int unsigned ProductW = 12;
  localparam int unsigned HalfUp = 112;
  localparam int unsigned HalfDown = 111;

  typedef logic signed [PosCalcW-1:0] pos_calc_t;
  typedef logic signed [DopplerW-1:0] doppler_t;

  typedef enum logic [3:0] {
    SetIdle,
    SetRead,
    SetCheck,
    SetPosition,
    SetCentre,
    SetScale,
    SetFraction,
    SetSum,
    SetAnchor,
    SetSlot,
    SetDone
  } set_state_e;

  set_state_e state_q;
  l1_flags_t flags_q;
  logic held_q;
  latch_t entry_q;
  logic [3:0] status_q;
  cm_pos_t start_q;
  cm_pos_t anchor_q;
  carr_rate_t centre_q;
  cm_pos_t width;
  cm_pos_t half;

  assign width = cm_pos_t'(1) << req_i.cm_width;
  assign half  = width >> 1;

  // position divider, shared by the host chip and the l1 code phase
  logic pos_start;
  logic [PosNumW-1:0] pos_num;
  logic pos_done;
  logic [PosNumW-1:0] pos_quot;
  logic [9:0] pos_rem;

  hwk_acq_divide #(
      .NumW   (PosNumW),
      .Divisor(CaLength)
  ) u_pos_divide (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(pos_start),
      .num_i  (pos_num),
      .done_o (pos_done),
      .quot_o (pos_quot),
      .rem_o  (pos_rem)
  );

  // doppler centre: |d1| = 224 a + b, then 1395 a + floor((1395 b + half) / 224)
  doppler_t doppler_q;
  logic negative_q;
  logic [DopplerW-1:0] magnitude_q;
  logic whole_start;
  logic whole_done;
  logic [DopplerW-1:0] whole_quot;
  logic [7:0] whole_rem;

  hwk_acq_divide #(
      .NumW   (DopplerW),
      .Divisor(CentreDivisor)
  ) u_whole_divide (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(whole_start),
      .num_i  (magnitude_q),
      .done_o (whole_done),
      .quot_o (whole_quot),
      .rem_o  (whole_rem)
  );

  logic signed [QuotientW+ProductW-1:0] whole_scaled;
  logic signed [8+ProductW:0] rem_scaled;

  hwk_corr_mult #(
      .AW(QuotientW),
      .BW(ProductW)
  ) u_whole_mult (
      .clk_i(clk_i),
      .a_i  ($signed(whole_quot[QuotientW-1:0])),
      .b_i  (ProductW'(CentreFactor)),
      .p_o  (whole_scaled)
  );

  hwk_corr_mult #(
      .AW(9),
      .BW(ProductW)
  ) u_rem_mult (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, whole_rem})),
      .b_i  (ProductW'(CentreFactor)),
      .p_o  (rem_scaled)
  );

  logic frac_start;
  logic frac_done;
  logic [FracNumW-1:0] frac_quot;
  logic [7:0] frac_rem;

  hwk_acq_divide #(
      .NumW   (FracNumW),
      .Divisor(CentreDivisor)
  ) u_frac_divide (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(frac_start),
      .num_i  (FracNumW'(rem_scaled)),
      .done_o (frac_done),
      .quot_o (frac_quot),
      .rem_o  (frac_rem)
  );

  logic [1:0] wait_q;
  logic [31:0] sum_q;
  logic [8:0] round_sum;
  logic round_up;

  // the rounding works on the magnitude, so a negative doppler adds 111 instead of 112 to keep
  // halves rounding up
  assign round_sum = {1'b0, frac_rem} + 9'(negative_q ? HalfDown : HalfUp);
  assign round_up  = (round_sum >= 9'(CentreDivisor));

  // sequence
  logic check_fail;
  logic [3:0] check_status;

  always_comb begin
    check_status = StatusSearched;
    if (!held_q) begin
      check_status = StatusNoLatch;
    end else if (!flags_q.seen || flags_q.gen != entry_q.gen || !flags_q.phase_lock) begin
      check_status = StatusNoLock;
    end else if (!flags_q.bit_sync) begin
      check_status = StatusNoBitSync;
    end
  end

  assign check_fail = (check_status != StatusSearched);
  assign latch_rd_valid_o = (state_q == SetRead) && (wait_q == '0);
  assign latch_rd_chan_o = channel_t'(req_i.cm_chan);
  assign pos_start = (state_q == SetCheck && !check_fail) || (state_q == SetIdle && start_i
                                                              && !req_i.cm_from_l1);
  assign pos_num = (state_q == SetIdle) ? PosNumW'({req_i.cm_start, 12'd0}) + PosNumW'(CaLength - 1)
      : PosNumW'({entry_q.nco.code_chip[9:0], entry_q.nco.code_frac[31:21]});
  assign whole_start = (state_q == SetPosition) && pos_done && req_i.cm_from_l1;
  assign frac_start = (state_q == SetScale) && (wait_q == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SetIdle;
      wait_q <= '0;
      status_q <= StatusSearched;
      start_q <= '0;
      anchor_q <= '0;
      centre_q <= '0;
      flags_q <= '0;
      held_q <= 1'b0;
      negative_q <= 1'b0;
    end else begin
      unique case (state_q)
        SetIdle: begin
          if (start_i) begin
            status_q <= StatusSearched;
            centre_q <= req_i.centre;
            wait_q   <= '0;
            state_q  <= req_i.cm_from_l1 ? SetRead : SetPosition;
          end
        end
        SetRead: begin
          if (wait_q == '0) begin
            flags_q <= flags_i[req_i.cm_chan];
            held_q  <= latch_held_i[req_i.cm_chan];
            wait_q  <= 2'd1;
          end
          if (latch_rd_done_i) begin
            state_q <= SetCheck;
          end
        end
        SetCheck: begin
          status_q <= check_status;
          state_q  <= check_fail ? SetDone : SetPosition;
        end
        SetPosition: begin
          negative_q <= doppler_q[DopplerW-1];
          if (pos_done) begin
            if (req_i.cm_from_l1) begin
              pos_calc_t position;
              position = pos_calc_t'({entry_q.nco.code_period[4:0], pos_quot[10:0]})
                       - pos_calc_t'(half);
              start_q <= cm_pos_t'(position[PosCalcW-1] ? position + pos_calc_t'(CmPositions)
                  : position);
              state_q <= SetCentre;
            end else begin
              start_q <= cm_pos_t'(pos_quot);
              state_q <= SetAnchor;
            end
          end
        end
        SetCentre: begin
          wait_q <= '0;
          if (whole_done) begin
            state_q <= SetScale;
          end
        end
        SetScale: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 2'd3) begin
            state_q <= SetFraction;
          end
        end
        SetFraction: begin
          if (frac_done) begin
            state_q <= SetSum;
          end
        end
        SetSum: begin
          state_q <= SetAnchor;
        end
        SetAnchor: begin
          pos_calc_t anchor;
          if (req_i.cm_from_l1) begin
            centre_q <= negative_q ? -sum_q : sum_q;
          end
          anchor = pos_calc_t'(start_q) + pos_calc_t'(width) - pos_calc_t'(1);
          anchor_q <= cm_pos_t'((anchor >= pos_calc_t'(CmPositions)) ?
              anchor - pos_calc_t'(CmPositions) : anchor);
          state_q <= SetSlot;
        end
        SetSlot: begin
          state_q <= SetDone;
        end
        SetDone: begin
          state_q <= SetIdle;
        end
        default: state_q <= SetIdle;
      endcase
    end
  end

  // latch entry, doppler and its magnitude, and the centre's magnitude
  always_ff @(posedge clk_i) begin
    if (state_q == SetSum) begin
      sum_q <= 32'(whole_scaled) + 32'(frac_quot) + 32'(round_up);
    end
    if (latch_rd_done_i && state_q == SetRead) begin
      entry_q <= latch_rd_data_i;
    end
    doppler_q   <= doppler_t'(entry_q.rates.carr_rate) - doppler_t'(l1_if_rate_i);
    magnitude_q <= doppler_q[DopplerW-1] ? DopplerW'(-doppler_q) : DopplerW'(doppler_q);
  end

  // code slot and fraction of the anchor: 1023 p0 = 2048 slot + frac
  logic [CmSlotW+CmFracW-1:0] anchor_scaled_q;

  always_ff @(posedge clk_i) begin
    anchor_scaled_q <= {anchor_q, 10'd0} - (CmSlotW + CmFracW)'(anchor_q);
  end

  assign done_o = (state_q == SetDone);

  always_comb begin
    window_o = '0;
    window_o.status = status_q;
    window_o.start = start_q;
    window_o.anchor = anchor_q;
    window_o.slot = anchor_scaled_q[CmFracW+:CmSlotW];
    window_o.frac = anchor_scaled_q[CmFracW-1:0];
    window_o.centre = centre_q;
  end

  `HWK_ASSERT(start_when_idle_a, start_i |-> state_q == SetIdle, clk_i, rst_ni)
  `HWK_ASSERT(anchor_in_period_a, done_o |-> anchor_q < cm_pos_t'(CmPositions), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)

endmodule
