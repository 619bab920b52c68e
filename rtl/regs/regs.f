${HWK_ROOT}/rtl/regs/hwk_regs_top.sv
