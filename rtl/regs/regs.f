${HWK_ROOT}/rtl/regs/hwk_regs_pkg.sv
${HWK_ROOT}/rtl/regs/hwk_regs_top.sv
