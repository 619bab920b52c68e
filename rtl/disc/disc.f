${HWK_ROOT}/rtl/disc/hwk_disc_pkg.sv
${HWK_ROOT}/rtl/disc/hwk_disc_cordic.sv
${HWK_ROOT}/rtl/disc/hwk_disc_quot.sv
${HWK_ROOT}/rtl/disc/hwk_disc_top.sv
