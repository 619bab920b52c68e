-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/disc/disc.f
-f ${HWK_ROOT}/rtl/loop/loop.f
${HWK_ROOT}/rtl/lock/hwk_lock_pkg.sv
${HWK_ROOT}/dv/unit/be/be_lock_model.sv
-f ${HWK_ROOT}/rtl/be/be.f
${HWK_ROOT}/dv/cov/hwk_cov_be.sv
${HWK_ROOT}/dv/unit/be/tb_be_smoke.sv
${HWK_ROOT}/dv/unit/be/hwk_be_queue_check.sv
${HWK_ROOT}/dv/unit/be/hwk_be_done_check.sv
${HWK_ROOT}/dv/unit/be/hwk_be_order_check.sv
