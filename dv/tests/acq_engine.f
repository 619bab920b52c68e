-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/code/code.f
-f ${HWK_ROOT}/rtl/fft/fft.f
${HWK_ROOT}/rtl/corr/hwk_corr_carrier_table.sv
${HWK_ROOT}/rtl/corr/hwk_corr_mult.sv
-f ${HWK_ROOT}/rtl/acq/acq.f
${HWK_ROOT}/dv/cov/hwk_cov_acq.sv
${HWK_ROOT}/dv/cov/hwk_cov_fft.sv
${HWK_ROOT}/dv/unit/fft/hwk_fft_chain_check.sv
${HWK_ROOT}/dv/env/hwk_model_code_pkg.sv
${HWK_ROOT}/dv/unit/acq/tb_acq_smoke.sv
${HWK_ROOT}/dv/unit/acq/tb_acq_engine.sv
