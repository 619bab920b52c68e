[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/common/hwk_rst_entry.sv rtl/regs/hwk_regs_pkg.sv rtl/regs/hwk_regs_top.sv formal_regs_top.sv --top formal_regs_top
prep -top formal_regs_top

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv ../../rtl/pkg/hwk_pkg.sv
rtl/common/hwk_rst_entry.sv ../../rtl/common/hwk_rst_entry.sv
rtl/regs/hwk_regs_pkg.sv ../../rtl/regs/hwk_regs_pkg.sv
rtl/regs/hwk_regs_top.sv ../../rtl/regs/hwk_regs_top.sv
formal_regs_top.sv
