${HWK_ROOT}/rtl/lock/hwk_lock_pkg.sv
${HWK_ROOT}/rtl/lock/hwk_lock_log2_table.sv
${HWK_ROOT}/rtl/lock/hwk_lock_mul.sv
${HWK_ROOT}/rtl/lock/hwk_lock_log2.sv
${HWK_ROOT}/rtl/lock/hwk_lock_cn0.sv
${HWK_ROOT}/rtl/lock/hwk_lock_hist.sv
${HWK_ROOT}/rtl/lock/hwk_lock_regs.sv
${HWK_ROOT}/rtl/lock/hwk_lock_handover.sv
${HWK_ROOT}/rtl/lock/hwk_lock_top.sv
