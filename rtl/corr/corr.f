${HWK_ROOT}/rtl/corr/hwk_corr_pkg.sv
${HWK_ROOT}/rtl/corr/hwk_corr_carrier_table.sv
${HWK_ROOT}/rtl/corr/hwk_corr_mult.sv
${HWK_ROOT}/rtl/corr/hwk_corr_arm.sv
${HWK_ROOT}/rtl/corr/hwk_corr_setup.sv
${HWK_ROOT}/rtl/corr/hwk_corr_front.sv
${HWK_ROOT}/rtl/corr/hwk_corr_nco.sv
${HWK_ROOT}/rtl/corr/hwk_corr_datapath.sv
${HWK_ROOT}/rtl/corr/hwk_corr_merge.sv
${HWK_ROOT}/rtl/corr/hwk_corr_top.sv
