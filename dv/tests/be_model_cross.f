-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/disc/disc.f
-f ${HWK_ROOT}/rtl/loop/loop.f
-f ${HWK_ROOT}/rtl/code/code.f
-f ${HWK_ROOT}/rtl/lock/lock.f
-f ${HWK_ROOT}/rtl/be/be.f
${HWK_ROOT}/dv/cov/hwk_cov_be.sv
${HWK_ROOT}/dv/cov/hwk_cov_handover.sv
${HWK_ROOT}/dv/env/hwk_model_code_pkg.sv
${HWK_ROOT}/dv/env/hwk_model_pkg.sv
${HWK_ROOT}/dv/env/hwk_model_be_pkg.sv
${HWK_ROOT}/dv/unit/be/tb_be_model.sv
${HWK_ROOT}/dv/unit/be/tb_be_model_cross.sv
${HWK_ROOT}/dv/unit/be/hwk_be_queue_check.sv
${HWK_ROOT}/dv/unit/be/hwk_be_done_check.sv
${HWK_ROOT}/dv/unit/be/hwk_be_order_check.sv
