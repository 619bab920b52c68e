-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/fft/fft.f
${HWK_ROOT}/dv/cov/hwk_cov_fft.sv
${HWK_ROOT}/dv/unit/fft/hwk_fft_frame_delay_check.sv
${HWK_ROOT}/dv/unit/fft/hwk_fft_inbuf_check.sv
${HWK_ROOT}/dv/unit/fft/hwk_fft_reorder_check.sv
${HWK_ROOT}/dv/unit/fft/hwk_fft_input_check.sv
${HWK_ROOT}/dv/unit/fft/hwk_fft_output_check.sv
${HWK_ROOT}/dv/unit/fft/hwk_fft_chain_check.sv
${HWK_ROOT}/dv/unit/fft/tb_fft_smoke.sv
