${HWK_ROOT}/rtl/meas/hwk_meas_top.sv
