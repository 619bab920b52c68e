${HWK_ROOT}/rtl/snap/hwk_snap_pkg.sv
${HWK_ROOT}/rtl/snap/hwk_snap_band.sv
${HWK_ROOT}/rtl/snap/hwk_snap_regs.sv
${HWK_ROOT}/rtl/snap/hwk_snap_top.sv
