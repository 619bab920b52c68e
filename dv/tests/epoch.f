-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/sched/sched.f
-f ${HWK_ROOT}/rtl/meas/meas.f
${HWK_ROOT}/dv/cov/hwk_cov_sched.sv
${HWK_ROOT}/dv/unit/meas/tb_epoch.sv
