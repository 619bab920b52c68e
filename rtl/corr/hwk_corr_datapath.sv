`include "hwk_assert.svh"

module hwk_corr_datapath
  import hwk_pkg::*;
  import hwk_corr_pkg::*;
(
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        lane_valid_i,
    input  logic                                                        lane_first_i,
    input  logic                                                        lane_last_i,
    input  sample_duo_t                                                 lane_duo_i,
    input  logic         [NumLanes-1:0][        7:0]                    lane_index_i,
    input  arm_replica_t [NumLanes-1:0]                                 lane_replica_i,
    input  logic         [NumLanes-1:0]                                 lane_after_i,
    output logic                                                        sums_valid_o,
    output part_t        [         1:0][NumArms-1:0][NumSlots-1:0][1:0] sums_o
);

  // reset entry
  logic rst_n;

  hwk_rst_entry u_rst_entry (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Depth = 8;
  localparam int unsigned MultIn = 2;
  localparam int unsigned Rotate = 5;
  localparam int unsigned Despread = 6;
  localparam int unsigned Gather = 7;

  typedef struct packed {
    logic                        valid;
    logic                        first;
    logic                        last;
    arm_replica_t [NumLanes-1:0] replica;
    logic [NumLanes-1:0]         after;
  } side_t;

  typedef logic signed [LevelW-1:0] level_t;
  typedef logic signed [TableW-1:0] table_t;
  typedef logic signed [ProductW-1:0] product_t;

  side_t side_q[Depth];
  logic [NumLanes-1:0][7:0] index_q;
  level_t [NumLanes-1:0] level_i_q[MultIn:1];
  level_t [NumLanes-1:0] level_q_q[MultIn:1];
  table_t [NumLanes-1:0] cos_d;
  table_t [NumLanes-1:0] sin_d;
  table_t [NumLanes-1:0] cos_q;
  table_t [NumLanes-1:0] sin_q;
  product_t [NumLanes-1:0][3:0] product;
  rotated_t [NumLanes-1:0][1:0] rotated_q;
  rotated_t [NumArms-1:0][NumLanes-1:0][1:0] term_q;
  lane_sum_t [1:0][NumArms-1:0][NumSlots-1:0][1:0] gather_q;
  part_t [1:0][NumArms-1:0][NumSlots-1:0][1:0] part_q;
  part_t [1:0][NumArms-1:0][NumSlots-1:0][1:0] part_d;

  function automatic level_t level_of(sample_code_t code);
    return $signed({code, 1'b1});
  endfunction

  // side band delay line
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < Depth; k++) begin
        side_q[k] <= '0;
      end
    end else begin
      side_q[0] <= '{
          valid: lane_valid_i,
          first: lane_first_i,
          last: lane_last_i,
          replica: lane_replica_i,
          after: lane_after_i
      };
      for (int unsigned k = 1; k < Depth; k++) begin
        side_q[k] <= side_q[k-1];
      end
    end
  end

  // table index, dithered in the nco stage, and sample levels
  always_ff @(posedge clk_i) begin
    index_q <= lane_index_i;
    level_i_q[1][0] <= level_of(lane_duo_i.first.i);
    level_i_q[1][1] <= level_of(lane_duo_i.second.i);
    level_q_q[1][0] <= level_of(lane_duo_i.first.q);
    level_q_q[1][1] <= level_of(lane_duo_i.second.q);
    level_i_q[MultIn] <= level_i_q[1];
    level_q_q[MultIn] <= level_q_q[1];
  end

  // carrier table
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    hwk_corr_carrier_table u_table (
        .index_i(index_q[l]),
        .cos_o  (cos_d[l]),
        .sin_o  (sin_d[l])
    );

    // rotation products: xi c, xq s, xq c, xi s
    hwk_corr_mult #(
        .AW(LevelW),
        .BW(TableW)
    ) u_mult_ic (
        .clk_i(clk_i),
        .a_i  (level_i_q[MultIn][l]),
        .b_i  (cos_q[l]),
        .p_o  (product[l][0])
    );

    hwk_corr_mult #(
        .AW(LevelW),
        .BW(TableW)
    ) u_mult_qs (
        .clk_i(clk_i),
        .a_i  (level_q_q[MultIn][l]),
        .b_i  (sin_q[l]),
        .p_o  (product[l][1])
    );

    hwk_corr_mult #(
        .AW(LevelW),
        .BW(TableW)
    ) u_mult_qc (
        .clk_i(clk_i),
        .a_i  (level_q_q[MultIn][l]),
        .b_i  (cos_q[l]),
        .p_o  (product[l][2])
    );

    hwk_corr_mult #(
        .AW(LevelW),
        .BW(TableW)
    ) u_mult_is (
        .clk_i(clk_i),
        .a_i  (level_i_q[MultIn][l]),
        .b_i  (sin_q[l]),
        .p_o  (product[l][3])
    );
  end

  always_ff @(posedge clk_i) begin
    cos_q <= cos_d;
    sin_q <= sin_d;
  end

  // rotated sample
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      rotated_q[l][0] <= rotated_t'(product[l][0]) + rotated_t'(product[l][1]);
      rotated_q[l][1] <= rotated_t'(product[l][2]) - rotated_t'(product[l][3]);
    end
  end

  // chip wipe-off
  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < NumArms; a++) begin
      for (int unsigned l = 0; l < NumLanes; l++) begin
        for (int unsigned c = 0; c < 2; c++) begin
          term_q[a][l][c] <= side_q[Rotate].replica[l][a].chip ? -rotated_q[l][c] : rotated_q[l][c];
        end
      end
    end
  end

  // both lanes into the slot and the side of the dump they belong to
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned a = 0; a < NumArms; a++) begin
        for (int unsigned s = 0; s < NumSlots; s++) begin
          for (int unsigned c = 0; c < 2; c++) begin
            lane_sum_t sum;
            sum = '0;
            for (int unsigned l = 0; l < NumLanes; l++) begin
              if (side_q[Despread].after[l] == p[0] && side_q[Despread].replica[l][a].slot == s[0]) begin
                sum = sum + lane_sum_t'(term_q[a][l][c]);
              end
            end
            gather_q[p][a][s][c] <= sum;
          end
        end
      end
    end
  end

  // block partial sums
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned a = 0; a < NumArms; a++) begin
        for (int unsigned s = 0; s < NumSlots; s++) begin
          for (int unsigned c = 0; c < 2; c++) begin
            part_d[p][a][s][c] = (side_q[Gather].first ? part_t'(0) : part_q[p][a][s][c])
                               + part_t'(gather_q[p][a][s][c]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      part_q <= '0;
      sums_valid_o <= 1'b0;
    end else begin
      sums_valid_o <= side_q[Gather].valid && side_q[Gather].last;
      if (side_q[Gather].valid) begin
        part_q <= part_d;
      end
    end
  end

  assign sums_o = part_q;

  `HWK_ASSERT(first_is_valid_a, side_q[Gather].first |-> side_q[Gather].valid, clk_i, rst_ni)

endmodule
