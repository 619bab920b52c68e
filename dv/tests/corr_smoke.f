-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/code/code.f
-f ${HWK_ROOT}/rtl/corr/corr.f
${HWK_ROOT}/dv/unit/corr/tb_corr_smoke.sv
