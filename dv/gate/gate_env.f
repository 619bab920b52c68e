+incdir+${HWK_ROOT}/rtl/common
+incdir+${HWK_ROOT}/dv/env
${HWK_ROOT}/dv/env/hwk_env_regs_pkg.sv
${HWK_ROOT}/dv/env/hwk_model_code_pkg.sv
${HWK_ROOT}/dv/env/hwk_model_pkg.sv
${HWK_ROOT}/dv/env/hwk_model_be_pkg.sv
${HWK_ROOT}/dv/env/hwk_env_pkg.sv
${HWK_ROOT}/dv/env/hwk_env_if.sv
${HWK_ROOT}/dv/env/hwk_env_axi_mem.sv
