[tasks]
order
slots
bounds

[options]
mode prove
slots: depth 4
bounds: depth 4
timeout 900

[engines]
order: abc pdr
slots: smtbmc yices
bounds: smtbmc bitwuzla

[script]
order: read_slang -D SYNTHESIS -D ORDER -I rtl/common rtl/pkg/hwk_pkg.sv rtl/dma/hwk_dma_pkg.sv hwk_ram_sp_keep.sv rtl/dma/hwk_dma_ring.sv formal_dma_ring.sv --top formal_dma_ring
slots: read_slang -D SYNTHESIS -D SLOTS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/dma/hwk_dma_pkg.sv hwk_ram_sp_keep.sv rtl/dma/hwk_dma_ring.sv formal_dma_ring.sv --top formal_dma_ring
bounds: read_slang -D SYNTHESIS -D BOUNDS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/dma/hwk_dma_pkg.sv hwk_ram_sp_keep.sv rtl/dma/hwk_dma_ring.sv formal_dma_ring.sv --top formal_dma_ring
prep -top formal_dma_ring

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv ../../rtl/pkg/hwk_pkg.sv
rtl/dma/hwk_dma_pkg.sv ../../rtl/dma/hwk_dma_pkg.sv
rtl/dma/hwk_dma_ring.sv ../../rtl/dma/hwk_dma_ring.sv
hwk_ram_sp_keep.sv
formal_dma_ring.sv
