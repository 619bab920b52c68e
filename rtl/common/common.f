+incdir+${HWK_ROOT}/rtl/common
${HWK_ROOT}/rtl/pkg/hwk_pkg.sv
${HWK_ROOT}/rtl/common/hwk_ram_sp.sv
${HWK_ROOT}/rtl/common/hwk_ram_1r1w.sv
${HWK_ROOT}/rtl/common/hwk_sync2.sv
${HWK_ROOT}/rtl/common/hwk_rst_sync.sv
${HWK_ROOT}/rtl/common/hwk_rst_entry.sv
${HWK_ROOT}/rtl/common/hwk_fifo_sync.sv
${HWK_ROOT}/rtl/common/hwk_fifo_async.sv
