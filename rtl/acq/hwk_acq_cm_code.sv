`include "hwk_assert.svh"

module hwk_acq_cm_code
  import hwk_pkg::*;
  import hwk_code_pkg::*;
  import hwk_acq_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  lfsr_state_t                poly_i,
    input  lfsr_state_t                chip0_state_i,
    input  logic                       prepare_i,
    input  cm_slot_t                   slot_i,
    input  cm_frac_t                   frac_i,
    output logic                       ready_o,
    input  logic                       restart_i,
    input  logic                       step_i,
    output logic        [FftLanes-1:0] chips_o,
    output logic        [FftLanes-1:0] zero_o
);

  localparam int unsigned LaneW = CmFracW + 2;
  localparam int unsigned WordAdvance = FftLanes * CaLength;
  localparam cm_slot_t LastSlot = cm_slot_t'(L2CompositeLength - 1);
  localparam cm_slot_t SlotCount = cm_slot_t'(L2CompositeLength);

  typedef enum logic [1:0] {
    CodeIdle,
    CodeLoad,
    CodeSkip,
    CodeReady
  } code_state_e;

  code_state_e state_q;
  cm_chip_t skip_q;
  cm_slot_t slot_q;
  cm_frac_t frac_q;
  cm_slot_t anchor_slot_q;
  cm_frac_t anchor_frac_q;
  lfsr_state_t anchor_state_q;
  lfsr_state_t state;
  logic chip;
  logic gen_load;
  logic gen_step;
  lfsr_state_t gen_load_state;
  logic last_chip;
  logic next_chip;
  lfsr_state_t stepped;
  logic [LaneW-1:0] word_sum;
  logic [1:0] advance;
  logic chip_moves;

  assign last_chip = (slot_q[CmSlotW-1:1] == cm_chip_t'(CmLastChip));
  assign stepped   = lfsr_step(state, poly_i);
  assign next_chip = last_chip ? chip0_state_i[0] : stepped[0];

  // lanes: composite slot offsets 0 to 2 from the word's first sample
  always_comb begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      logic [1:0] offset;
      logic [1:0] half_slots;
      offset = 2'((LaneW'(frac_q) + LaneW'(l * CaLength)) >> CmFracW);
      half_slots = 2'(slot_q[0]) + offset;
      zero_o[l] = half_slots[0];
      chips_o[l] = half_slots[1] ? next_chip : chip;
    end
  end

  // advance by four samples
  assign word_sum = LaneW'(frac_q) + LaneW'(WordAdvance);
  assign advance = word_sum[CmFracW+:2];
  assign chip_moves = (2'(slot_q[0]) + advance) >= 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CodeIdle;
      skip_q <= '0;
      slot_q <= '0;
      frac_q <= '0;
      anchor_slot_q <= '0;
      anchor_frac_q <= '0;
      anchor_state_q <= '0;
    end else begin
      unique case (state_q)
        CodeIdle, CodeReady: begin
          if (prepare_i) begin
            anchor_slot_q <= slot_i;
            anchor_frac_q <= frac_i;
            skip_q <= slot_i[CmSlotW-1:1];
            state_q <= CodeLoad;
          end
        end
        CodeLoad: begin
          state_q <= CodeSkip;
        end
        CodeSkip: begin
          if (skip_q == '0) begin
            anchor_state_q <= state;
            state_q <= CodeReady;
          end else begin
            skip_q <= skip_q - 1'b1;
          end
        end
        default: state_q <= CodeIdle;
      endcase

      if (restart_i) begin
        slot_q <= anchor_slot_q;
        frac_q <= anchor_frac_q;
      end else if (step_i) begin
        cm_slot_t slot_next;
        slot_next = slot_q + cm_slot_t'(advance);
        slot_q <= (slot_next > LastSlot) ? slot_next - SlotCount : slot_next;
        frac_q <= word_sum[CmFracW-1:0];
      end
    end
  end

  assign gen_load = (state_q == CodeLoad) || restart_i || (step_i && chip_moves && last_chip);
  assign gen_step = ((state_q == CodeSkip) && (skip_q != '0))
                 || (step_i && chip_moves && !last_chip);
  assign gen_load_state = restart_i ? anchor_state_q : chip0_state_i;

  hwk_code_lfsr_gen u_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .poly_i      (poly_i),
      .load_i      (gen_load),
      .load_state_i(gen_load_state),
      .step_i      (gen_step),
      .chip_o      (chip),
      .state_o     (state)
  );

  assign ready_o = (state_q == CodeReady);

  `HWK_ASSERT(step_when_ready_a, step_i |-> state_q == CodeReady, clk_i, rst_ni)
  `HWK_ASSERT(restart_when_ready_a, restart_i |-> state_q == CodeReady, clk_i, rst_ni)
  `HWK_ASSERT(slot_in_period_a, slot_q <= LastSlot, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(state_known_a, state_q, clk_i, rst_ni)

endmodule
