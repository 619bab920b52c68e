${HWK_ROOT}/rtl/code/hwk_code_pkg.sv
