[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 540
reach: skip 528
timeout 1800

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/common/hwk_rst_entry.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv rtl/fft/hwk_fft_bank.sv rtl/fft/hwk_fft_stage_odd.sv rtl/fft/hwk_fft_stage_c8.sv rtl/fft/hwk_fft_stage_last.sv rtl/fft/hwk_fft_reorder.sv rtl/fft/hwk_fft_output.sv hwk_ram_sp_free.sv hwk_fft_bfly_free.sv formal_fft_output.sv --top formal_fft_output
reach: read_slang -D SYNTHESIS -D REACH -I rtl/common rtl/pkg/hwk_pkg.sv rtl/common/hwk_rst_entry.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv rtl/fft/hwk_fft_bank.sv rtl/fft/hwk_fft_stage_odd.sv rtl/fft/hwk_fft_stage_c8.sv rtl/fft/hwk_fft_stage_last.sv rtl/fft/hwk_fft_reorder.sv rtl/fft/hwk_fft_output.sv hwk_ram_sp_free.sv hwk_fft_bfly_free.sv formal_fft_output.sv --top formal_fft_output
setundef -undriven -anyseq
prep -top formal_fft_output

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv ../../rtl/pkg/hwk_pkg.sv
rtl/common/hwk_rst_entry.sv ../../rtl/common/hwk_rst_entry.sv
rtl/fft/hwk_fft_pkg.sv ../../rtl/fft/hwk_fft_pkg.sv
rtl/fft/hwk_fft_frame_delay.sv ../../rtl/fft/hwk_fft_frame_delay.sv
rtl/fft/hwk_fft_bank.sv ../../rtl/fft/hwk_fft_bank.sv
rtl/fft/hwk_fft_stage_odd.sv ../../rtl/fft/hwk_fft_stage_odd.sv
rtl/fft/hwk_fft_stage_c8.sv ../../rtl/fft/hwk_fft_stage_c8.sv
rtl/fft/hwk_fft_stage_last.sv ../../rtl/fft/hwk_fft_stage_last.sv
rtl/fft/hwk_fft_reorder.sv ../../rtl/fft/hwk_fft_reorder.sv
rtl/fft/hwk_fft_output.sv ../../rtl/fft/hwk_fft_output.sv
hwk_ram_sp_free.sv
hwk_fft_bfly_free.sv
formal_fft_output.sv
