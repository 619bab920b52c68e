-f ${HWK_ROOT}/rtl/common/common.f
${HWK_ROOT}/rtl/corr/hwk_corr_carrier_table.sv
${HWK_ROOT}/rtl/corr/hwk_corr_mult.sv
-f ${HWK_ROOT}/rtl/snap/snap.f
${HWK_ROOT}/dv/cov/hwk_cov_snap.sv
${HWK_ROOT}/dv/unit/snap/tb_snap.sv
