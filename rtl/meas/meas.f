${HWK_ROOT}/rtl/meas/hwk_meas_pkg.sv
${HWK_ROOT}/rtl/meas/hwk_meas_epoch.sv
${HWK_ROOT}/rtl/meas/hwk_meas_top.sv
