-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/code/code.f
-f ${HWK_ROOT}/rtl/corr/corr.f
${HWK_ROOT}/dv/cov/hwk_cov_corr.sv
${HWK_ROOT}/dv/env/hwk_model_code_pkg.sv
${HWK_ROOT}/dv/unit/corr/tb_corr_smoke.sv
