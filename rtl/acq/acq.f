${HWK_ROOT}/rtl/acq/hwk_acq_pkg.sv
${HWK_ROOT}/rtl/acq/hwk_acq_divide.sv
${HWK_ROOT}/rtl/acq/hwk_acq_cm_setup.sv
${HWK_ROOT}/rtl/acq/hwk_acq_cm_code.sv
${HWK_ROOT}/rtl/acq/hwk_acq_ctrl.sv
${HWK_ROOT}/rtl/acq/hwk_acq_wipe.sv
${HWK_ROOT}/rtl/acq/hwk_acq_prod.sv
${HWK_ROOT}/rtl/acq/hwk_acq_square.sv
${HWK_ROOT}/rtl/acq/hwk_acq_power.sv
${HWK_ROOT}/rtl/acq/hwk_acq_peak.sv
${HWK_ROOT}/rtl/acq/hwk_acq_latch.sv
${HWK_ROOT}/rtl/acq/hwk_acq_regs.sv
${HWK_ROOT}/rtl/acq/hwk_acq_feed.sv
${HWK_ROOT}/rtl/acq/hwk_acq_search.sv
${HWK_ROOT}/rtl/acq/hwk_acq_top.sv
