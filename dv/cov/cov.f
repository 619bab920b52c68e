${HWK_ROOT}/dv/cov/hwk_cov_regs.sv
${HWK_ROOT}/dv/cov/hwk_cov_sched.sv
${HWK_ROOT}/dv/cov/hwk_cov_corr.sv
${HWK_ROOT}/dv/cov/hwk_cov_handover.sv
${HWK_ROOT}/dv/cov/hwk_cov_be.sv
${HWK_ROOT}/dv/cov/hwk_cov_dma.sv
${HWK_ROOT}/dv/cov/hwk_cov_acq.sv
${HWK_ROOT}/dv/cov/hwk_cov_fft.sv
${HWK_ROOT}/dv/cov/hwk_cov_sp.sv
${HWK_ROOT}/dv/cov/hwk_cov_snap.sv
${HWK_ROOT}/dv/cov/hwk_cov_top.sv
