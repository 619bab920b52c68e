${HWK_ROOT}/rtl/loop/hwk_loop_pkg.sv
${HWK_ROOT}/rtl/loop/hwk_loop_mul.sv
${HWK_ROOT}/rtl/loop/hwk_loop_mul_port.sv
${HWK_ROOT}/rtl/loop/hwk_loop_mul_pair.sv
${HWK_ROOT}/rtl/loop/hwk_loop_add48.sv
${HWK_ROOT}/rtl/loop/hwk_loop_aid_split.sv
${HWK_ROOT}/rtl/loop/hwk_loop_aid_fold.sv
${HWK_ROOT}/rtl/loop/hwk_loop_filter.sv
