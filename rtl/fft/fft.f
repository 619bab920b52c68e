${HWK_ROOT}/rtl/fft/hwk_fft_top.sv
