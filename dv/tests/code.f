-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/code/code.f
${HWK_ROOT}/dv/env/hwk_model_code_pkg.sv
${HWK_ROOT}/dv/unit/code/tb_code.sv
