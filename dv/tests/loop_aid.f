-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/loop/loop.f
${HWK_ROOT}/dv/unit/loop/tb_loop_aid.sv
