[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/common/hwk_rst_entry.sv rtl/sched/hwk_sched_pkg.sv hwk_ram_sp_free.sv rtl/sched/hwk_sched_compare.sv rtl/sched/hwk_sched_ctx.sv rtl/sched/hwk_sched_regs.sv rtl/sched/hwk_sched_start.sv rtl/sched/hwk_sched_top.sv formal_sched_top.sv --top formal_sched_top
prep -top formal_sched_top
cutpoint hwk_sched_compare hwk_sched_start hwk_sched_regs

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv ../../rtl/pkg/hwk_pkg.sv
rtl/common/hwk_rst_entry.sv ../../rtl/common/hwk_rst_entry.sv
rtl/sched/hwk_sched_pkg.sv ../../rtl/sched/hwk_sched_pkg.sv
rtl/sched/hwk_sched_compare.sv ../../rtl/sched/hwk_sched_compare.sv
rtl/sched/hwk_sched_ctx.sv ../../rtl/sched/hwk_sched_ctx.sv
rtl/sched/hwk_sched_regs.sv ../../rtl/sched/hwk_sched_regs.sv
rtl/sched/hwk_sched_start.sv ../../rtl/sched/hwk_sched_start.sv
rtl/sched/hwk_sched_top.sv ../../rtl/sched/hwk_sched_top.sv
hwk_ram_sp_free.sv
formal_sched_top.sv
