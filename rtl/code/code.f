${HWK_ROOT}/rtl/code/hwk_code_pkg.sv
${HWK_ROOT}/rtl/code/hwk_code_jump.sv
${HWK_ROOT}/rtl/code/hwk_code_ca_gen.sv
${HWK_ROOT}/rtl/code/hwk_code_lfsr_gen.sv
