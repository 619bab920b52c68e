-f ${HWK_ROOT}/dv/tests/top_env.f
${HWK_ROOT}/dv/top/tb_top.sv
