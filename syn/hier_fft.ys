# gate counts of the fft engine by module, hierarchy kept
# run from the repository root: HWK_ROOT=$PWD TMPDIR=/tmp yosys -s syn/hier_fft.ys
read_slang -D SYNTHESIS -f rtl/common/common.f -f rtl/fft/fft.f syn/fakeram_blackbox.sv --top hwk_fft_top --keep-hierarchy
hierarchy -check -top hwk_fft_top
synth -top hwk_fft_top
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
opt_clean
stat
