${HWK_ROOT}/rtl/sched/hwk_sched_top.sv
