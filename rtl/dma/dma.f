${HWK_ROOT}/rtl/dma/hwk_dma_pkg.sv
${HWK_ROOT}/rtl/dma/hwk_dma_ring.sv
${HWK_ROOT}/rtl/dma/hwk_dma_slice.sv
${HWK_ROOT}/rtl/dma/hwk_dma_top.sv
