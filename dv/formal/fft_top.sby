[tasks]
input
pair0
pair1
pair2
pair3
output

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
input: read_slang -D SYNTHESIS -D PROVE_INPUT -I rtl/common rtl/pkg/hwk_pkg.sv rtl/common/hwk_rst_entry.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_twiddle_rom.sv rtl/fft/hwk_fft_twiddle.sv rtl/fft/hwk_fft_frame_delay.sv rtl/fft/hwk_fft_delay.sv rtl/fft/hwk_fft_bank.sv rtl/fft/hwk_fft_stage_odd.sv rtl/fft/hwk_fft_stage_even.sv rtl/fft/hwk_fft_stage_c8.sv rtl/fft/hwk_fft_stage_last.sv rtl/fft/hwk_fft_inbuf.sv rtl/fft/hwk_fft_reorder.sv rtl/fft/hwk_fft_pair.sv rtl/fft/hwk_fft_input.sv rtl/fft/hwk_fft_top.sv hwk_ram_sp_free.sv hwk_fft_bfly_free.sv hwk_fft_parts_free.sv formal_fft_top.sv --top formal_fft_top
pair0: read_slang -D SYNTHESIS -D PROVE_PAIR0 -D ASSUME_INPUT -I rtl/common rtl/pkg/hwk_pkg.sv rtl/common/hwk_rst_entry.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_twiddle_rom.sv rtl/fft/hwk_fft_twiddle.sv rtl/fft/hwk_fft_frame_delay.sv rtl/fft/hwk_fft_delay.sv rtl/fft/hwk_fft_bank.sv rtl/fft/hwk_fft_stage_odd.sv rtl/fft/hwk_fft_stage_even.sv rtl/fft/hwk_fft_stage_c8.sv rtl/fft/hwk_fft_stage_last.sv rtl/fft/hwk_fft_inbuf.sv rtl/fft/hwk_fft_reorder.sv rtl/fft/hwk_fft_pair.sv rtl/fft/hwk_fft_pair0.sv rtl/fft/hwk_fft_top.sv hwk_ram_sp_free.sv hwk_fft_bfly_free.sv hwk_fft_parts_free.sv formal_fft_top.sv --top formal_fft_top
pair1: read_slang -D SYNTHESIS -D PROVE_PAIR1 -D ASSUME_PAIR0 -I rtl/common rtl/pkg/hwk_pkg.sv rtl/common/hwk_rst_entry.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_twiddle_rom.sv rtl/fft/hwk_fft_twiddle.sv rtl/fft/hwk_fft_frame_delay.sv rtl/fft/hwk_fft_delay.sv rtl/fft/hwk_fft_bank.sv rtl/fft/hwk_fft_stage_odd.sv rtl/fft/hwk_fft_stage_even.sv rtl/fft/hwk_fft_stage_c8.sv rtl/fft/hwk_fft_stage_last.sv rtl/fft/hwk_fft_inbuf.sv rtl/fft/hwk_fft_reorder.sv rtl/fft/hwk_fft_pair.sv rtl/fft/hwk_fft_pair1.sv rtl/fft/hwk_fft_top.sv hwk_ram_sp_free.sv hwk_fft_bfly_free.sv hwk_fft_parts_free.sv formal_fft_top.sv --top formal_fft_top
pair2: read_slang -D SYNTHESIS -D PROVE_PAIR2 -D ASSUME_PAIR1 -I rtl/common rtl/pkg/hwk_pkg.sv rtl/common/hwk_rst_entry.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_twiddle_rom.sv rtl/fft/hwk_fft_twiddle.sv rtl/fft/hwk_fft_frame_delay.sv rtl/fft/hwk_fft_delay.sv rtl/fft/hwk_fft_bank.sv rtl/fft/hwk_fft_stage_odd.sv rtl/fft/hwk_fft_stage_even.sv rtl/fft/hwk_fft_stage_c8.sv rtl/fft/hwk_fft_stage_last.sv rtl/fft/hwk_fft_inbuf.sv rtl/fft/hwk_fft_reorder.sv rtl/fft/hwk_fft_pair.sv rtl/fft/hwk_fft_pair2.sv rtl/fft/hwk_fft_top.sv hwk_ram_sp_free.sv hwk_fft_bfly_free.sv hwk_fft_parts_free.sv formal_fft_top.sv --top formal_fft_top
pair3: read_slang -D SYNTHESIS -D PROVE_PAIR3 -D ASSUME_PAIR2 -I rtl/common rtl/pkg/hwk_pkg.sv rtl/common/hwk_rst_entry.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_twiddle_rom.sv rtl/fft/hwk_fft_twiddle.sv rtl/fft/hwk_fft_frame_delay.sv rtl/fft/hwk_fft_delay.sv rtl/fft/hwk_fft_bank.sv rtl/fft/hwk_fft_stage_odd.sv rtl/fft/hwk_fft_stage_even.sv rtl/fft/hwk_fft_stage_c8.sv rtl/fft/hwk_fft_stage_last.sv rtl/fft/hwk_fft_inbuf.sv rtl/fft/hwk_fft_reorder.sv rtl/fft/hwk_fft_pair.sv rtl/fft/hwk_fft_pair3.sv rtl/fft/hwk_fft_top.sv hwk_ram_sp_free.sv hwk_fft_bfly_free.sv hwk_fft_parts_free.sv formal_fft_top.sv --top formal_fft_top
output: read_slang -D SYNTHESIS -D PROVE_OUTPUT -D ASSUME_INPUT -D ASSUME_PAIR0 -D ASSUME_PAIR1 -D ASSUME_PAIR2 -D ASSUME_PAIR3 -I rtl/common rtl/pkg/hwk_pkg.sv rtl/common/hwk_rst_entry.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_twiddle_rom.sv rtl/fft/hwk_fft_twiddle.sv rtl/fft/hwk_fft_frame_delay.sv rtl/fft/hwk_fft_delay.sv rtl/fft/hwk_fft_bank.sv rtl/fft/hwk_fft_stage_odd.sv rtl/fft/hwk_fft_stage_even.sv rtl/fft/hwk_fft_stage_c8.sv rtl/fft/hwk_fft_stage_last.sv rtl/fft/hwk_fft_inbuf.sv rtl/fft/hwk_fft_reorder.sv rtl/fft/hwk_fft_pair.sv rtl/fft/hwk_fft_output.sv rtl/fft/hwk_fft_top.sv hwk_ram_sp_free.sv hwk_fft_bfly_free.sv hwk_fft_parts_free.sv formal_fft_top.sv --top formal_fft_top
setundef -undriven -anyseq
prep -top formal_fft_top

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv ../../rtl/pkg/hwk_pkg.sv
rtl/common/hwk_rst_entry.sv ../../rtl/common/hwk_rst_entry.sv
rtl/fft/hwk_fft_pkg.sv ../../rtl/fft/hwk_fft_pkg.sv
rtl/fft/hwk_fft_twiddle_rom.sv ../../rtl/fft/hwk_fft_twiddle_rom.sv
rtl/fft/hwk_fft_twiddle.sv ../../rtl/fft/hwk_fft_twiddle.sv
rtl/fft/hwk_fft_frame_delay.sv ../../rtl/fft/hwk_fft_frame_delay.sv
rtl/fft/hwk_fft_delay.sv ../../rtl/fft/hwk_fft_delay.sv
rtl/fft/hwk_fft_bank.sv ../../rtl/fft/hwk_fft_bank.sv
rtl/fft/hwk_fft_stage_odd.sv ../../rtl/fft/hwk_fft_stage_odd.sv
rtl/fft/hwk_fft_stage_even.sv ../../rtl/fft/hwk_fft_stage_even.sv
rtl/fft/hwk_fft_stage_c8.sv ../../rtl/fft/hwk_fft_stage_c8.sv
rtl/fft/hwk_fft_stage_last.sv ../../rtl/fft/hwk_fft_stage_last.sv
rtl/fft/hwk_fft_inbuf.sv ../../rtl/fft/hwk_fft_inbuf.sv
rtl/fft/hwk_fft_reorder.sv ../../rtl/fft/hwk_fft_reorder.sv
rtl/fft/hwk_fft_pair.sv ../../rtl/fft/hwk_fft_pair.sv
rtl/fft/hwk_fft_input.sv ../../rtl/fft/hwk_fft_input.sv
rtl/fft/hwk_fft_pair0.sv ../../rtl/fft/hwk_fft_pair0.sv
rtl/fft/hwk_fft_pair1.sv ../../rtl/fft/hwk_fft_pair1.sv
rtl/fft/hwk_fft_pair2.sv ../../rtl/fft/hwk_fft_pair2.sv
rtl/fft/hwk_fft_pair3.sv ../../rtl/fft/hwk_fft_pair3.sv
rtl/fft/hwk_fft_output.sv ../../rtl/fft/hwk_fft_output.sv
rtl/fft/hwk_fft_top.sv ../../rtl/fft/hwk_fft_top.sv
hwk_ram_sp_free.sv
hwk_fft_bfly_free.sv
hwk_fft_parts_free.sv
formal_fft_top.sv
