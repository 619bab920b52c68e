`include "hwk_assert.svh"

module hwk_acq_power
  import hwk_pkg::*;
  import hwk_acq_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  bin_t                             bin_count_i,
    input  logic                             fft_valid_i,
    input  logic                             fft_first_i,
    input  fft_meta_t                        fft_meta_i,
    input  fft_exp_t                         fft_exp_i,
    input  logic                             fft_sat_i,
    input  fft_word_t                        fft_data_i,
    output logic                             sum_valid_o,
    output logic                             sum_first_o,
    output logic                             sum_last_o,
    output word_index_t                      sum_word_o,
    output bin_t                             sum_bin_o,
    output logic        [FftLanes-1:0][31:0] sum_o,
    output logic                             pass_valid_o,
    output logic                             pass_first_o,
    output logic                             pass_last_o,
    output logic                             pass_flush_o,
    output word_index_t                      pass_word_o,
    output logic        [FftLanes-1:0][31:0] pass_o,
    output exp_sum_t                         reference_o,
    output logic                             acc_sat_o,
    output logic                             fft_sat_o
);

  localparam int unsigned Depth = 9;
  localparam int unsigned PowerStage = 5;
  localparam int unsigned ReadStage = 6;
  localparam int unsigned DataStage = 7;
  localparam int unsigned WriteStage = 8;
  localparam int unsigned HalfWords = FftWords / 2;
  localparam int unsigned HalfAddrW = FftWordW - 1;
  localparam int unsigned ShiftW2 = 10;

  typedef logic signed [ShiftW2-1:0] align_t;
  typedef logic [31:0] power_t;

  typedef struct packed {
    logic        valid;
    logic        flush;
    logic        pass;
    logic        first;
    logic        last;
    logic        first_ms;
    logic        last_ms;
    logic        prn_first;
    bin_t        bin;
    logic        buffer;
    word_index_t word;
    align_t      shift;
  } side_t;

  acq_tag_t tag;
  logic inverse;
  logic frame_start;
  logic prn_first;
  logic prn_last;
  exp_sum_t total;
  exp_sum_t reference_q;
  logic buffer_q;
  logic pending_q;
  logic flush_q;
  word_index_t flush_word_q;
  word_index_t word_q;
  word_index_t word;
  side_t side;
  side_t [Depth-1:0] side_q;
  logic acc_sat_q;
  logic fft_sat_q;

  assign tag = acq_tag_t'(fft_meta_i.tag);
  assign inverse = fft_valid_i && fft_meta_i.inverse;
  assign frame_start = (inverse && fft_first_i) || (flush_q && flush_word_q == '0);
  assign prn_first = tag.first_ms && (tag.bin == '0);
  assign prn_last = tag.last_ms && (tag.bin == bin_count_i - 1'b1);
  assign total = tag.exp_sum + exp_sum_t'(fft_exp_i);
  assign word = fft_first_i ? '0 : word_q + 1'b1;

  // frame side band, alignment shift and buffer choice
  always_comb begin
    side = '0;
    side.valid = inverse || flush_q;
    side.flush = flush_q;
    side.pass = frame_start ? pending_q || flush_q : side_q[0].pass;
    side.buffer = frame_start ? !buffer_q : buffer_q;
    if (flush_q) begin
      side.first = (flush_word_q == '0);
      side.last  = (flush_word_q == word_index_t'(FftWords - 1));
      side.word  = flush_word_q;
    end else begin
      side.first = fft_first_i;
      side.last = (word == word_index_t'(FftWords - 1));
      side.word = word;
      side.first_ms = tag.first_ms;
      side.last_ms = tag.last_ms;
      side.prn_first = prn_first;
      side.bin = tag.bin;
      if (prn_first) begin
        side.shift = -align_t'(AlignHeadroom);
      end else begin
        side.shift = (align_t'(total) - align_t'(reference_q)) * 2 - align_t'(AlignHeadroom);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
      word_q <= '0;
      reference_q <= '0;
      buffer_q <= 1'b0;
      pending_q <= 1'b0;
      flush_q <= 1'b0;
      flush_word_q <= '0;
      fft_sat_q <= 1'b0;
    end else begin
      side_q[0] <= side;
      for (int unsigned k = 1; k < Depth; k++) begin
        side_q[k] <= side_q[k-1];
      end
      if (inverse) begin
        word_q <= word;
      end
      if (frame_start) begin
        buffer_q <= !buffer_q;
      end
      if (inverse && fft_first_i) begin
        pending_q <= tag.last_ms && !prn_last;
        if (prn_first) begin
          reference_q <= total;
        end
      end else if (flush_q) begin
        pending_q <= 1'b0;
      end
      if (inverse && fft_first_i && prn_first) begin
        fft_sat_q <= fft_sat_i;
      end else if (inverse && fft_sat_i) begin
        fft_sat_q <= 1'b1;
      end
      if (inverse && side.last && prn_last) begin
        flush_q <= 1'b1;
        flush_word_q <= '0;
      end else if (flush_q) begin
        flush_word_q <= flush_word_q + 1'b1;
        if (side.last) begin
          flush_q <= 1'b0;
        end
      end
    end
  end

  // squared magnitude
  fft_word_t z_q;
  logic signed [FftLanes-1:0][1:0][2*FftDataW-1:0] square;
  power_t [FftLanes-1:0] power_q;
  logic [FftLanes-1:0][63:0] wide_q;
  power_t [FftLanes-1:0] aligned_q;
  logic [FftLanes-1:0] align_sat_q;
  power_t [FftLanes-1:0] acc_q;
  logic [FftLanes-1:0] add_sat_q;

  always_ff @(posedge clk_i) begin
    z_q <= fft_data_i;
  end

  for (genvar l = 0; l < FftLanes; l++) begin : g_square
    hwk_acq_square #(
        .W(FftDataW)
    ) u_square_re (
        .clk_i(clk_i),
        .a_i  (z_q[l].re),
        .p_o  (square[l][0])
    );

    hwk_acq_square #(
        .W(FftDataW)
    ) u_square_im (
        .clk_i(clk_i),
        .a_i  (z_q[l].im),
        .p_o  (square[l][1])
    );
  end

  // power, shift by the exponent difference, clip
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      align_t shift;
      power_q[l] <= power_t'(square[l][0]) + power_t'(square[l][1]);
      shift = side_q[PowerStage-1].shift;
      if (!shift[ShiftW2-1]) begin
        wide_q[l] <= {32'h0, power_q[l]} << ((shift > align_t'(32)) ? 6'd32 : 6'(shift));
      end else begin
        wide_q[l] <= {32'h0, power_q[l] >> ((-shift > align_t'(32)) ? 6'd32 : 6'(-shift))};
      end
      align_sat_q[l] <= |wide_q[l][63:32];
      aligned_q[l]   <= (|wide_q[l][63:32]) ? '1 : wide_q[l][31:0];
    end
  end

  // accumulation buffers: two buffers, four lanes, two halves; a frame reads its
  // first words while the frame before still writes its last ones, so the halves
  // are separate macros
  logic [1:0][FftLanes-1:0][1:0] ram_en;
  logic [1:0][FftLanes-1:0][1:0] ram_we;
  logic [1:0][FftLanes-1:0][1:0][HalfAddrW-1:0] ram_addr;
  power_t [1:0][FftLanes-1:0][1:0] ram_rdata;
  power_t [FftLanes-1:0] read_data;
  side_t read_side;
  side_t data_side;
  side_t write_side;

  assign read_side  = side_q[ReadStage-1];
  assign data_side  = side_q[DataStage-1];
  assign write_side = side_q[WriteStage-1];

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned l = 0; l < FftLanes; l++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          logic write_hit;
          logic read_hit;
          write_hit = write_side.valid && !write_side.flush && (write_side.buffer == b[0])
                   && (write_side.word[FftWordW-1] == h[0]);
          read_hit = read_side.valid && (read_side.buffer != b[0])
                  && (read_side.word[FftWordW-1] == h[0]);
          ram_en[b][l][h] = write_hit || read_hit;
          ram_we[b][l][h] = write_hit;
          ram_addr[b][l][h] = write_hit ? write_side.word[HalfAddrW-1:0] :
              read_side.word[HalfAddrW-1:0];
        end
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    for (genvar l = 0; l < FftLanes; l++) begin : g_lane
      for (genvar h = 0; h < 2; h++) begin : g_half
        hwk_ram_sp #(
            .Depth   (HalfWords),
            .Width   (32),
            .HoldRead(1'b0)
        ) u_acc (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .en_i   (ram_en[b][l][h]),
            .we_i   (ram_we[b][l][h]),
            .addr_i (ram_addr[b][l][h]),
            .wdata_i(acc_q[l]),
            .rdata_o(ram_rdata[b][l][h])
        );

        `HWK_ASSERT(one_access_a,
                    !(write_side.valid && !write_side.flush && write_side.buffer == b
                      && write_side.word[FftWordW-1] == h
                      && read_side.valid && read_side.buffer != b
                      && read_side.word[FftWordW-1] == h),
                    clk_i, rst_ni)
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      read_data[l] = ram_rdata[!data_side.buffer][l][data_side.word[FftWordW-1]];
    end
  end

  // noncoherent sum
  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < FftLanes; l++) begin
      logic [32:0] total_sum;
      total_sum = {1'b0, aligned_q[l]} + {1'b0, read_data[l]};
      if (data_side.first_ms) begin
        acc_q[l] <= aligned_q[l];
        add_sat_q[l] <= 1'b0;
      end else begin
        acc_q[l] <= total_sum[32] ? '1 : total_sum[31:0];
        add_sat_q[l] <= total_sum[32];
      end
    end
  end

  logic [FftLanes-1:0] align_sat_d;

  always_ff @(posedge clk_i) begin
    align_sat_d <= align_sat_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_sat_q <= 1'b0;
    end else if (write_side.valid && !write_side.flush) begin
      if (write_side.prn_first && write_side.first) begin
        acc_sat_q <= |{add_sat_q, align_sat_d};
      end else if (|{add_sat_q, align_sat_d}) begin
        acc_sat_q <= 1'b1;
      end
    end
  end

  // pass streams to the peak search
  always_ff @(posedge clk_i) begin
    pass_o <= read_data;
  end

  assign sum_valid_o = write_side.valid && !write_side.flush && write_side.last_ms;
  assign sum_first_o = write_side.first;
  assign sum_last_o = write_side.last;
  assign sum_word_o = write_side.word;
  assign sum_bin_o = write_side.bin;
  assign sum_o = acc_q;
  assign pass_valid_o = write_side.valid && write_side.pass;
  assign pass_first_o = write_side.first;
  assign pass_last_o = write_side.last;
  assign pass_flush_o = write_side.flush;
  assign pass_word_o = write_side.word;
  assign reference_o = reference_q;
  assign acc_sat_o = acc_sat_q;
  assign fft_sat_o = fft_sat_q;

  `HWK_ASSERT(no_frame_in_flush_a, flush_q |-> !inverse, clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(valid_known_a, {sum_valid_o, pass_valid_o}, clk_i, rst_ni)

endmodule
