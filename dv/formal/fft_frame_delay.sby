[tasks]
delay1
delay2
delay3
delay4
delay7
delay8
delay10
delay16
delay32
delay34
delay64
delay103
delay128
delay130
delay256

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
delay1: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=1
delay2: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=2
delay3: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=3
delay4: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=4
delay7: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=7
delay8: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=8
delay10: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=10
delay16: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=16
delay32: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=32
delay34: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=34
delay64: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=64
delay103: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=103
delay128: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=128
delay130: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=130
delay256: read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/fft/hwk_fft_pkg.sv rtl/fft/hwk_fft_frame_delay.sv formal_fft_frame_delay.sv --top formal_fft_frame_delay -G Delay=256
prep -top formal_fft_frame_delay

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv ../../rtl/pkg/hwk_pkg.sv
rtl/fft/hwk_fft_pkg.sv ../../rtl/fft/hwk_fft_pkg.sv
rtl/fft/hwk_fft_frame_delay.sv ../../rtl/fft/hwk_fft_frame_delay.sv
formal_fft_frame_delay.sv
