[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv rtl/fft/hwk_fft_bank.sv rtl/fft/hwk_fft_inbuf.sv hwk_ram_sp_free.sv formal_fft_inbuf.sv --top formal_fft_inbuf
prep -top formal_fft_inbuf

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv ../../rtl/pkg/hwk_pkg.sv
rtl/fft/hwk_fft_pkg.sv ../../rtl/fft/hwk_fft_pkg.sv
rtl/fft/hwk_fft_frame_delay.sv ../../rtl/fft/hwk_fft_frame_delay.sv
rtl/fft/hwk_fft_bank.sv ../../rtl/fft/hwk_fft_bank.sv
rtl/fft/hwk_fft_inbuf.sv ../../rtl/fft/hwk_fft_inbuf.sv
hwk_ram_sp_free.sv
formal_fft_inbuf.sv
