${HWK_ROOT}/rtl/dma/hwk_dma_top.sv
