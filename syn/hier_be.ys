# gate counts of the back end by module, hierarchy kept
# run from the repository root: HWK_ROOT=$PWD TMPDIR=/tmp yosys -s syn/hier_be.ys
read_slang -D SYNTHESIS -f rtl/common/common.f -f rtl/code/code.f -f rtl/disc/disc.f -f rtl/loop/loop.f -f rtl/lock/lock.f -f rtl/be/be.f syn/fakeram_blackbox.sv --top hwk_be_top --keep-hierarchy
hierarchy -check -top hwk_be_top
synth -top hwk_be_top
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
opt_clean
stat
