${HWK_ROOT}/rtl/sched/hwk_sched_pkg.sv
${HWK_ROOT}/rtl/sched/hwk_sched_regs.sv
${HWK_ROOT}/rtl/sched/hwk_sched_ctx.sv
${HWK_ROOT}/rtl/sched/hwk_sched_compare.sv
${HWK_ROOT}/rtl/sched/hwk_sched_start.sv
${HWK_ROOT}/rtl/sched/hwk_sched_top.sv
