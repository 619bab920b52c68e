${HWK_ROOT}/rtl/fft/hwk_fft_pkg.sv
${HWK_ROOT}/rtl/fft/hwk_fft_twiddle_rom.sv
${HWK_ROOT}/rtl/fft/hwk_fft_frame_delay.sv
${HWK_ROOT}/rtl/fft/hwk_fft_delay.sv
${HWK_ROOT}/rtl/fft/hwk_fft_bank.sv
${HWK_ROOT}/rtl/fft/hwk_fft_commutator.sv
${HWK_ROOT}/rtl/fft/hwk_fft_bfly.sv
${HWK_ROOT}/rtl/fft/hwk_fft_bfly_keep.sv
${HWK_ROOT}/rtl/fft/hwk_fft_bfly_quarter.sv
${HWK_ROOT}/rtl/fft/hwk_fft_cmul.sv
${HWK_ROOT}/rtl/fft/hwk_fft_c8mul.sv
${HWK_ROOT}/rtl/fft/hwk_fft_twiddle.sv
${HWK_ROOT}/rtl/fft/hwk_fft_stage_odd.sv
${HWK_ROOT}/rtl/fft/hwk_fft_stage_even.sv
${HWK_ROOT}/rtl/fft/hwk_fft_stage_c8.sv
${HWK_ROOT}/rtl/fft/hwk_fft_stage_last.sv
${HWK_ROOT}/rtl/fft/hwk_fft_inbuf.sv
${HWK_ROOT}/rtl/fft/hwk_fft_reorder.sv
${HWK_ROOT}/rtl/fft/hwk_fft_input.sv
${HWK_ROOT}/rtl/fft/hwk_fft_pair.sv
${HWK_ROOT}/rtl/fft/hwk_fft_pair0.sv
${HWK_ROOT}/rtl/fft/hwk_fft_pair1.sv
${HWK_ROOT}/rtl/fft/hwk_fft_pair2.sv
${HWK_ROOT}/rtl/fft/hwk_fft_pair3.sv
${HWK_ROOT}/rtl/fft/hwk_fft_output.sv
${HWK_ROOT}/rtl/fft/hwk_fft_top.sv
