`verilator_config
// the selected visit parameters feed the recurrences, and the finish fields are taken from param_q
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_nco.sv" -match "*'param'*"
// the visit copy is read only for the end and the latches
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_nco.sv" -match "*'param_q'*"
// the merge reads only the marker fields of a visit
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_merge.sv" -match "*'visit_i'*"
// a marker never reaches the setup stage
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_setup.sv" -match "*'visit_q'*"
// code helpers take whole positions and states, and each mode reads its own bits
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_pkg.sv" -match "*function variable*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_arm.sv" -match "*function variable*"
// the inverse lfsr step relies on bit 26 of every maximal mask being set
lint_off -rule UNUSEDSIGNAL -file "*/rtl/code/hwk_code_pkg.sv" -match "*'poly'*"
