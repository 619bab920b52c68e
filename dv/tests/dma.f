-f ${HWK_ROOT}/rtl/common/common.f
-f ${HWK_ROOT}/rtl/dma/dma.f
${HWK_ROOT}/dv/cov/hwk_cov_dma.sv
${HWK_ROOT}/dv/unit/dma/tb_dma_pkg.sv
${HWK_ROOT}/dv/unit/dma/tb_dma.sv
