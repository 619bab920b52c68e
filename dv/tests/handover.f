-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/code/code.f
-f ${HWK_ROOT}/rtl/lock/lock.f
${HWK_ROOT}/dv/cov/hwk_cov_handover.sv
${HWK_ROOT}/dv/unit/handover/tb_handover.sv
