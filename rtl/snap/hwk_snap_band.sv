`include "hwk_assert.svh"

module hwk_snap_band
  import hwk_pkg::*;
  import hwk_snap_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          start_i,
    input  sample_index_t start_sample_i,
    input  carr_rate_t    if_rate_i,
    input  shift_t        shift_i,
    input  logic          release_i,
    input  logic          stream_valid_i,
    input  sample_t       sample_i,
    input  sample_index_t sample_index_i,
    input  logic          sample_loss_i,
    input  logic          rd_en_i,
    input  snap_addr_t    rd_addr_i,
    output snap_word_t    rd_data_o,
    output snap_status_t  status_o
);

  band_state_e   state_q;
  sample_index_t start_q;
  carr_rate_t    if_rate_q;
  shift_t        shift_q;
  logic          invalid_q;
  logic          held_q;
  logic          capture_q;
  input_count_t  count_q;
  logic          take_first;
  logic          take;
  logic          last_input;
  logic          word_valid_q;
  snap_addr_t    word_addr_q;
  snap_word_t    word_q;

  // capture window
  assign take_first = (state_q == BandArmed) && stream_valid_i && (sample_index_i == start_q);
  assign take = take_first || ((state_q == BandRun) && stream_valid_i);
  assign last_input = (state_q == BandRun) && stream_valid_i && (count_q == input_count_t'(SnapInputs - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= BandIdle;
      start_q   <= '0;
      if_rate_q <= '0;
      shift_q   <= '0;
      invalid_q <= 1'b0;
      held_q    <= 1'b0;
      capture_q <= 1'b0;
      count_q   <= '0;
    end else if (release_i) begin
      state_q   <= BandIdle;
      start_q   <= '0;
      invalid_q <= 1'b0;
      held_q    <= 1'b0;
      capture_q <= 1'b0;
    end else begin
      case (state_q)
        BandIdle: begin
          if (start_i) begin
            state_q   <= BandArmed;
            start_q   <= start_sample_i;
            if_rate_q <= if_rate_i;
            shift_q   <= shift_i;
            invalid_q <= 1'b0;
            capture_q <= 1'b1;
          end
        end
        BandArmed: begin
          if (take_first) begin
            state_q <= BandRun;
            count_q <= input_count_t'(1);
          end
        end
        BandRun: begin
          if (last_input) begin
            state_q <= BandDrain;
          end else if (take) begin
            count_q <= count_q + 1'b1;
          end
        end
        BandDrain: begin
          if (word_valid_q && (word_addr_q == snap_addr_t'(SnapWords - 1))) begin
            state_q   <= BandHeld;
            held_q    <= 1'b1;
            capture_q <= 1'b0;
          end
        end
        default: ;
      endcase

      if (sample_loss_i && (state_q inside {BandArmed, BandRun, BandDrain})) begin
        invalid_q <= 1'b1;
      end
    end
  end

  // if nco and dither
  logic               a_valid_q;
  logic               a_first_q;
  sample_t            a_sample_q;
  logic        [ 7:0] a_dither_q;
  logic        [15:0] a_phase_q;
  phase_frac_t        phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_first_q <= 1'b0;
      phase_q   <= '0;
    end else begin
      a_valid_q <= take && !release_i;
      a_first_q <= take_first;
      if (take) begin
        phase_q <= take_first ? $unsigned(if_rate_q) : phase_q + $unsigned(if_rate_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      a_sample_q <= sample_i;
      a_dither_q <= bit_reverse8(take_first ? 8'd0 : count_q[7:0]);
      a_phase_q  <= take_first ? 16'd0 : phase_q[31:16];
    end
  end

  // table index
  logic          b_valid_q;
  logic          b_first_q;
  sample_t       b_sample_q;
  logic    [7:0] b_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_first_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q && !release_i;
      b_first_q <= a_first_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_sample_q <= a_sample_q;
    b_index_q  <= 8'((a_phase_q + 16'(a_dither_q)) >> 8);
  end

  // rotation by the negated if phase
  logic signed [  TableW-1:0] cos_value;
  logic signed [  TableW-1:0] sin_value;
  logic signed [  LevelW-1:0] level_i;
  logic signed [  LevelW-1:0] level_q;
  logic signed [ProductW-1:0] prod_ic;
  logic signed [ProductW-1:0] prod_qs;
  logic signed [ProductW-1:0] prod_qc;
  logic signed [ProductW-1:0] prod_is;

  hwk_corr_carrier_table u_table (
      .index_i(b_index_q),
      .cos_o  (cos_value),
      .sin_o  (sin_value)
  );

  assign level_i = {b_sample_q.i, 1'b1};
  assign level_q = {b_sample_q.q, 1'b1};

  hwk_corr_mult #(
      .AW(LevelW),
      .BW(TableW)
  ) u_mult_ic (
      .clk_i(clk_i),
      .a_i  (level_i),
      .b_i  (cos_value),
      .p_o  (prod_ic)
  );

  hwk_corr_mult #(
      .AW(LevelW),
      .BW(TableW)
  ) u_mult_qs (
      .clk_i(clk_i),
      .a_i  (level_q),
      .b_i  (sin_value),
      .p_o  (prod_qs)
  );

  hwk_corr_mult #(
      .AW(LevelW),
      .BW(TableW)
  ) u_mult_qc (
      .clk_i(clk_i),
      .a_i  (level_q),
      .b_i  (cos_value),
      .p_o  (prod_qc)
  );

  hwk_corr_mult #(
      .AW(LevelW),
      .BW(TableW)
  ) u_mult_is (
      .clk_i(clk_i),
      .a_i  (level_i),
      .b_i  (sin_value),
      .p_o  (prod_is)
  );

  logic [MultLatency-1:0] m_valid_q;
  logic [MultLatency-1:0] m_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= '0;
      m_first_q <= '0;
    end else if (release_i) begin
      m_valid_q <= '0;
      m_first_q <= '0;
    end else begin
      m_valid_q <= {m_valid_q[MultLatency-2:0], b_valid_q};
      m_first_q <= {m_first_q[MultLatency-2:0], b_first_q};
    end
  end

  mix_t c_mix_i_q;
  mix_t c_mix_q_q;
  logic c_valid_q;
  logic c_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_first_q <= 1'b0;
    end else begin
      c_valid_q <= m_valid_q[MultLatency-1] && !release_i;
      c_first_q <= m_first_q[MultLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    c_mix_i_q <= MixW'(prod_ic) + MixW'(prod_qs);
    c_mix_q_q <= MixW'(prod_qc) - MixW'(prod_is);
  end

  // integrate and dump
  sum_t                          acc_i_q;
  sum_t                          acc_q_q;
  logic                          restart_q;
  decim_phase_t                  decim_q;
  output_count_t                 out_count_q;
  sum_t                          sum_i;
  sum_t                          sum_q;
  logic          [DecimPhaseW:0] decim_sum;
  logic                          dump;
  logic                          d_valid_q;
  output_count_t                 d_index_q;
  sum_t                          d_sum_i_q;
  sum_t                          d_sum_q_q;

  assign sum_i = ((c_first_q || restart_q) ? '0 : acc_i_q) + SumW'(c_mix_i_q);
  assign sum_q = ((c_first_q || restart_q) ? '0 : acc_q_q) + SumW'(c_mix_q_q);
  assign decim_sum = (c_first_q ? '0 : {1'b0, decim_q}) + (DecimPhaseW + 1)'(DecimStep);
  assign dump = decim_sum >= (DecimPhaseW + 1)'(DecimModulus);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_i_q     <= '0;
      acc_q_q     <= '0;
      restart_q   <= 1'b0;
      decim_q     <= '0;
      out_count_q <= '0;
      d_valid_q   <= 1'b0;
      d_index_q   <= '0;
      d_sum_i_q   <= '0;
      d_sum_q_q   <= '0;
    end else begin
      d_valid_q <= c_valid_q && dump && !release_i;
      if (c_valid_q) begin
        acc_i_q <= sum_i;
        acc_q_q <= sum_q;
        restart_q <= dump;
        decim_q   <= dump ? DecimPhaseW'(decim_sum - (DecimPhaseW + 1)'(DecimModulus))
                          : DecimPhaseW'(decim_sum);
        if (c_first_q) begin
          out_count_q <= output_count_t'(dump);
        end else begin
          out_count_q <= out_count_q + output_count_t'(dump);
        end
        if (dump) begin
          d_index_q <= c_first_q ? '0 : out_count_q;
          d_sum_i_q <= sum_i;
          d_sum_q_q <= sum_q;
        end
      end
    end
  end

  // requantize to the odd-level code
  function automatic sample_code_t requantize(sum_t value, shift_t shift);
    sum_t scaled;
    scaled = value >>> ({1'b0, shift} + 5'd1);
    if (scaled > sum_t'(7)) begin
      return sample_code_t'(7);
    end else if (scaled < -sum_t'(8)) begin
      return sample_code_t'(-8);
    end
    return sample_code_t'(scaled);
  endfunction

  logic          e_valid_q;
  output_count_t e_index_q;
  sample_t       e_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q  <= 1'b0;
      e_index_q  <= '0;
      e_sample_q <= '0;
    end else begin
      e_valid_q <= d_valid_q && !release_i;
      if (d_valid_q) begin
        e_index_q    <= d_index_q;
        e_sample_q.i <= requantize(d_sum_i_q, shift_q);
        e_sample_q.q <= requantize(d_sum_q_q, shift_q);
      end
    end
  end

  // pack four outputs per word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_addr_q  <= '0;
      word_q       <= '0;
    end else begin
      word_valid_q <= e_valid_q && (e_index_q[1:0] == 2'd3) && !release_i;
      if (e_valid_q) begin
        word_q[e_index_q[1:0]] <= e_sample_q;
        word_addr_q <= snap_addr_t'(e_index_q >> 2);
      end
    end
  end

  // snapshot ram
  snap_word_t ram_rdata;

  hwk_ram_sp #(
      .Depth(SnapWords),
      .Width($bits(snap_word_t))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (word_valid_q || rd_en_i),
      .we_i   (word_valid_q),
      .addr_i (word_valid_q ? word_addr_q : rd_addr_i),
      .wdata_i(word_q),
      .rdata_o(ram_rdata)
  );

  assign rd_data_o = ram_rdata;

  // status
  // state decodes are kept in their own registers so the status port is registered
  assign status_o.valid = held_q;
  assign status_o.capturing = capture_q;
  assign status_o.invalid = invalid_q;
  assign status_o.start = start_q;

  `HWK_ASSERT(start_when_idle_a, start_i |-> (state_q == BandIdle), clk_i, rst_ni)
  `HWK_ASSERT(held_mirror_a, held_q == (state_q == BandHeld), clk_i, rst_ni)
  `HWK_ASSERT(capture_mirror_a, capture_q == (state_q inside {BandArmed, BandRun, BandDrain}),
              clk_i, rst_ni)
  `HWK_ASSERT(read_not_while_writing_a, rd_en_i |-> !word_valid_q, clk_i, rst_ni)
  `HWK_ASSERT(read_not_capturing_a, rd_en_i |-> !status_o.capturing, clk_i, rst_ni)
  `HWK_ASSERT(stream_spacing_a, take |=> !stream_valid_i [* 3], clk_i, rst_ni)
  `HWK_ASSERT(no_skipped_start_a,
              (state_q == BandArmed) && stream_valid_i |-> sample_index_i <= start_q, clk_i, rst_ni)
  `HWK_ASSERT(count_in_range_a, count_q < input_count_t'(SnapInputs), clk_i, rst_ni)
  `HWK_ASSERT_KNOWN(status_known_a, {status_o.valid, status_o.capturing, status_o.invalid}, clk_i,
                    rst_ni)

endmodule
