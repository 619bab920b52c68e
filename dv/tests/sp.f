-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/sp/sp.f
${HWK_ROOT}/dv/cov/hwk_cov_sp.sv
${HWK_ROOT}/dv/unit/sp/tb_sp.sv
