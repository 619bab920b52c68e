# gate counts of the lock unit by module, hierarchy kept
# run from the repository root: HWK_ROOT=$PWD TMPDIR=/tmp yosys -s syn/hier_lock.ys
read_slang -D SYNTHESIS -f rtl/common/common.f -f rtl/code/code.f -f rtl/lock/lock.f syn/fakeram_blackbox.sv --top hwk_lock_top --keep-hierarchy
hierarchy -check -top hwk_lock_top
synth -top hwk_lock_top
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
opt_clean
stat
