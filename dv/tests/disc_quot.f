-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/disc/disc.f
${HWK_ROOT}/dv/unit/disc/tb_disc_quot.sv
