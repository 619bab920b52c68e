-f ${HWK_ROOT}/rtl/hwk_top.f
-f ${HWK_ROOT}/dv/gate/gate_env.f
${HWK_ROOT}/dv/gate/tb_gate_test.sv
