-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/regs/regs.f
${HWK_ROOT}/dv/env/hwk_env_regs_pkg.sv
${HWK_ROOT}/dv/cov/hwk_cov_regs.sv
${HWK_ROOT}/dv/unit/regs/tb_regs.sv
