-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/sched/sched.f
${HWK_ROOT}/dv/cov/hwk_cov_sched.sv
${HWK_ROOT}/dv/unit/sched/tb_sched.sv
