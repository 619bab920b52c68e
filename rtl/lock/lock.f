${HWK_ROOT}/rtl/lock/hwk_lock_top.sv
