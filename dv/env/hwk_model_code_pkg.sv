package hwk_model_code_pkg;

  import hwk_pkg::*;

  localparam int unsigned GoldAllOnes = 10'h3ff;

  // code phase selection, IS-GPS-200 Table 3-Ia
  function automatic void ca_tap_pair(int unsigned prn, output int unsigned t1,
                                      output int unsigned t2);
    int unsigned taps[38][2] = '{
        '{0, 0},
        '{2, 6},
        '{3, 7},
        '{4, 8},
        '{5, 9},
        '{1, 9},
        '{2, 10},
        '{1, 8},
        '{2, 9},
        '{3, 10},
        '{2, 3},
        '{3, 4},
        '{5, 6},
        '{6, 7},
        '{7, 8},
        '{8, 9},
        '{9, 10},
        '{1, 4},
        '{2, 5},
        '{3, 6},
        '{4, 7},
        '{5, 8},
        '{6, 9},
        '{1, 3},
        '{4, 6},
        '{5, 7},
        '{6, 8},
        '{7, 9},
        '{8, 10},
        '{1, 6},
        '{2, 7},
        '{3, 8},
        '{4, 9},
        '{5, 10},
        '{4, 10},
        '{1, 7},
        '{2, 8},
        '{4, 10}
    };
    if (prn < 1 || prn > 37) prn = 1;
    t1 = taps[prn][0];
    t2 = taps[prn][1];
  endfunction

  function automatic bit [9:0] g1_next(bit [9:0] g);
    return {g[8:0], g[2] ^ g[9]};
  endfunction

  function automatic bit [9:0] g2_next(bit [9:0] g);
    return {g[8:0], g[1] ^ g[2] ^ g[5] ^ g[7] ^ g[8] ^ g[9]};
  endfunction

  function automatic bit [26:0] lfsr_next(bit [26:0] state, bit [26:0] poly);
    return (state >> 1) ^ (state[0] ? poly : 27'd0);
  endfunction

  // staged C/A state {g2, g1} for chip k of the period
  function automatic bit [19:0] ca_state_at(int unsigned chip);
    bit [9:0] g1;
    bit [9:0] g2;
    g1 = GoldAllOnes;
    g2 = GoldAllOnes;
    for (int unsigned k = 0; k < chip; k++) begin
      g1 = g1_next(g1);
      g2 = g2_next(g2);
    end
    return {g2, g1};
  endfunction

  // one period of chips, chip k at index k
  function automatic void ca_chips(int unsigned prn, output bit chips[CaLength]);
    int unsigned t1;
    int unsigned t2;
    bit [9:0] g1;
    bit [9:0] g2;
    ca_tap_pair(prn, t1, t2);
    g1 = GoldAllOnes;
    g2 = GoldAllOnes;
    for (int unsigned k = 0; k < CaLength; k++) begin
      chips[k] = g1[9] ^ g2[t1-1] ^ g2[t2-1];
      g1 = g1_next(g1);
      g2 = g2_next(g2);
    end
  endfunction

endpackage
