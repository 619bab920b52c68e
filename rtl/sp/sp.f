${HWK_ROOT}/rtl/sp/hwk_sp_pkg.sv
${HWK_ROOT}/rtl/sp/hwk_sp_capture.sv
${HWK_ROOT}/rtl/sp/hwk_sp_ring.sv
${HWK_ROOT}/rtl/sp/hwk_sp_hist.sv
${HWK_ROOT}/rtl/sp/hwk_sp_regs.sv
${HWK_ROOT}/rtl/sp/hwk_sp_top.sv
