`verilator_config
// package constants serve many units, and each build uses a subset
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/hwk_pkg.sv"
// assertion disable-iff terms sample the asynchronous reset synchronously
lint_off -rule SYNCASYNCNET
// each install image takes the whole staging image and reads its own fields
lint_off -rule UNUSEDSIGNAL -file "*/rtl/sched/hwk_sched_pkg.sv" -match "*function variable*"
