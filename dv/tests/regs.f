-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/regs/regs.f
${HWK_ROOT}/dv/unit/regs/tb_regs.sv
