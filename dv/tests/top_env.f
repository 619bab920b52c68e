-f ${HWK_ROOT}/rtl/hwk_top.f
+incdir+${HWK_ROOT}/dv/env
+incdir+${HWK_ROOT}/dv/top
${HWK_ROOT}/dv/env/hwk_env_regs_pkg.sv
${HWK_ROOT}/dv/env/hwk_model_code_pkg.sv
${HWK_ROOT}/dv/env/hwk_model_pkg.sv
${HWK_ROOT}/dv/env/hwk_model_be_pkg.sv
${HWK_ROOT}/dv/env/hwk_env_pkg.sv
${HWK_ROOT}/dv/env/hwk_model_fft_pkg.sv
${HWK_ROOT}/dv/env/hwk_model_acq_pkg.sv
${HWK_ROOT}/dv/env/hwk_env_if.sv
${HWK_ROOT}/dv/env/hwk_env_rf.sv
${HWK_ROOT}/dv/env/hwk_env_axi_mem.sv
${HWK_ROOT}/dv/env/hwk_env_corr_mon.sv
${HWK_ROOT}/dv/env/hwk_env_ring_mon.sv
${HWK_ROOT}/dv/env/hwk_env_stream_mon.sv
-f ${HWK_ROOT}/dv/cov/cov.f
${HWK_ROOT}/dv/unit/fft/hwk_fft_chain_check.sv
