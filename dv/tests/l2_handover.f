-f ${HWK_ROOT}/dv/tests/top_env.f
${HWK_ROOT}/dv/top/tb_l2_handover.sv
