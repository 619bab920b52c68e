`include "hwk_assert.svh"

module hwk_fft_twiddle
  import hwk_pkg::*;
  import hwk_fft_pkg::*;
(
    input  logic           clk_i,
    input  twiddle_index_t index_i,
    input  logic           inverse_i,
    output fft_cplx_t      w_o,
    output twiddle_mode_t  mode_o
);

  localparam int unsigned QuadrantW = TwiddleIndexW - TwiddleAddrW;

  typedef logic [QuadrantW-1:0] quadrant_t;

  twiddle_index_t index_q;
  logic           inverse_q;
  twiddle_addr_t  offset;
  twiddle_addr_t  addr_q;
  quadrant_t      quadrant_q;
  logic           upper_q;
  twiddle_mode_t  mode_q;
  logic           inverse_fold_q;
  twiddle_mag_t   table_cos;
  twiddle_mag_t   table_sin;
  twiddle_mag_t   cos_q;
  twiddle_mag_t   sin_q;
  quadrant_t      quadrant_rom_q;
  logic           upper_rom_q;
  twiddle_mode_t  mode_rom_q;
  logic           inverse_rom_q;
  twiddle_mag_t   octant_cos_mag;
  twiddle_mag_t   octant_sin_mag;
  fft_data_t      octant_cos;
  fft_data_t      octant_sin;
  fft_data_t      cos_value;
  fft_data_t      sin_value;
  fft_cplx_t      w_q;
  twiddle_mode_t  mode_out_q;

  // fold into the first octant
  assign offset = index_q[TwiddleAddrW-1:0];

  always_ff @(posedge clk_i) begin
    index_q <= index_i;
    inverse_q <= inverse_i;
    upper_q <= offset > twiddle_addr_t'(OctantSize);
    addr_q         <= (offset > twiddle_addr_t'(OctantSize)) ?
        twiddle_addr_t'(QuadrantSize) - offset : offset;
    quadrant_q <= index_q[TwiddleIndexW-1:TwiddleAddrW];
    inverse_fold_q <= inverse_q;
    if (index_q == '0) begin
      mode_q <= TwiddleOne;
    end else if (index_q == twiddle_index_t'(QuadrantSize)) begin
      mode_q <= TwiddleQuarter;
    end else begin
      mode_q <= TwiddleGeneral;
    end
  end

  // octant lookup
  hwk_fft_twiddle_rom u_rom (
      .addr_i(addr_q),
      .cos_o (table_cos),
      .sin_o (table_sin)
  );

  always_ff @(posedge clk_i) begin
    cos_q          <= table_cos;
    sin_q          <= table_sin;
    quadrant_rom_q <= quadrant_q;
    upper_rom_q    <= upper_q;
    mode_rom_q     <= mode_q;
    inverse_rom_q  <= inverse_fold_q;
  end

  // unfold by octant and quadrant, conjugate for the forward direction
  assign octant_cos_mag = upper_rom_q ? sin_q : cos_q;
  assign octant_sin_mag = upper_rom_q ? cos_q : sin_q;
  assign octant_cos     = fft_data_t'({1'b0, octant_cos_mag});
  assign octant_sin     = fft_data_t'({1'b0, octant_sin_mag});

  always_comb begin
    case (quadrant_rom_q)
      2'd0: begin
        cos_value = octant_cos;
        sin_value = octant_sin;
      end
      2'd1: begin
        cos_value = -octant_sin;
        sin_value = octant_cos;
      end
      2'd2: begin
        cos_value = -octant_cos;
        sin_value = -octant_sin;
      end
      default: begin
        cos_value = octant_sin;
        sin_value = -octant_cos;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    w_q.re     <= cos_value;
    w_q.im     <= inverse_rom_q ? sin_value : -sin_value;
    mode_out_q <= mode_rom_q;
  end

  assign w_o    = w_q;
  assign mode_o = mode_out_q;

endmodule
