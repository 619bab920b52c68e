package hwk_code_pkg;

  import hwk_pkg::*;

  typedef struct packed {
    logic [3:0] first;
    logic [3:0] second;
  } ca_taps_t;

  // code phase selection, IS-GPS-200 table 3-Ia
  function automatic ca_taps_t ca_taps(logic [5:0] prn);
    case (prn)
      6'd1:    return '{first: 4'd2, second: 4'd6};
      6'd2:    return '{first: 4'd3, second: 4'd7};
      6'd3:    return '{first: 4'd4, second: 4'd8};
      6'd4:    return '{first: 4'd5, second: 4'd9};
      6'd5:    return '{first: 4'd1, second: 4'd9};
      6'd6:    return '{first: 4'd2, second: 4'd10};
      6'd7:    return '{first: 4'd1, second: 4'd8};
      6'd8:    return '{first: 4'd2, second: 4'd9};
      6'd9:    return '{first: 4'd3, second: 4'd10};
      6'd10:   return '{first: 4'd2, second: 4'd3};
      6'd11:   return '{first: 4'd3, second: 4'd4};
      6'd12:   return '{first: 4'd5, second: 4'd6};
      6'd13:   return '{first: 4'd6, second: 4'd7};
      6'd14:   return '{first: 4'd7, second: 4'd8};
      6'd15:   return '{first: 4'd8, second: 4'd9};
      6'd16:   return '{first: 4'd9, second: 4'd10};
      6'd17:   return '{first: 4'd1, second: 4'd4};
      6'd18:   return '{first: 4'd2, second: 4'd5};
      6'd19:   return '{first: 4'd3, second: 4'd6};
      6'd20:   return '{first: 4'd4, second: 4'd7};
      6'd21:   return '{first: 4'd5, second: 4'd8};
      6'd22:   return '{first: 4'd6, second: 4'd9};
      6'd23:   return '{first: 4'd1, second: 4'd3};
      6'd24:   return '{first: 4'd4, second: 4'd6};
      6'd25:   return '{first: 4'd5, second: 4'd7};
      6'd26:   return '{first: 4'd6, second: 4'd8};
      6'd27:   return '{first: 4'd7, second: 4'd9};
      6'd28:   return '{first: 4'd8, second: 4'd10};
      6'd29:   return '{first: 4'd1, second: 4'd6};
      6'd30:   return '{first: 4'd2, second: 4'd7};
      6'd31:   return '{first: 4'd3, second: 4'd8};
      6'd32:   return '{first: 4'd4, second: 4'd9};
      6'd33:   return '{first: 4'd5, second: 4'd10};
      6'd34:   return '{first: 4'd4, second: 4'd10};
      6'd35:   return '{first: 4'd1, second: 4'd7};
      6'd36:   return '{first: 4'd2, second: 4'd8};
      6'd37:   return '{first: 4'd4, second: 4'd10};
      default: return '{first: 4'd1, second: 4'd2};
    endcase
  endfunction

  function automatic gold_state_t g1_step(gold_state_t g);
    return {g[8:0], g[2] ^ g[9]};
  endfunction

  function automatic gold_state_t g2_step(gold_state_t g);
    return {g[8:0], g[1] ^ g[2] ^ g[5] ^ g[7] ^ g[8] ^ g[9]};
  endfunction

  function automatic logic ca_chip(logic g1_out, gold_state_t g2, ca_taps_t taps);
    logic chip;
    chip = g1_out;
    for (int unsigned k = 0; k < GoldW; k++) begin
      if (32'(taps.first) == k + 1 || 32'(taps.second) == k + 1) begin
        chip = chip ^ g2[k];
      end
    end
    return chip;
  endfunction

  function automatic lfsr_state_t lfsr_step(lfsr_state_t s, lfsr_state_t poly);
    return (s >> 1) ^ (s[0] ? poly : '0);
  endfunction

  // inverse of lfsr_step, defined when poly has bit 26 set as every maximal 27-stage mask does
  function automatic lfsr_state_t lfsr_step_back(lfsr_state_t s, lfsr_state_t poly);
    logic out;
    out = s[LfsrW-1] & poly[LfsrW-1];
    return {s[LfsrW-2:0] ^ (out ? poly[LfsrW-2:0] : '0), out};
  endfunction

  function automatic gold_state_t g1_step_back(gold_state_t g);
    return {g[0] ^ g[3], g[9:1]};
  endfunction

  function automatic gold_state_t g2_step_back(gold_state_t g);
    return {g[0] ^ g[2] ^ g[3] ^ g[6] ^ g[8] ^ g[9], g[9:1]};
  endfunction

endpackage
