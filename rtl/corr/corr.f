${HWK_ROOT}/rtl/corr/hwk_corr_top.sv
