-f ${HWK_ROOT}/dv/tests/top_env.f
${HWK_ROOT}/dv/top/tb_loops_l1.sv
