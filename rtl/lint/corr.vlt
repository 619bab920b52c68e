`verilator_config
// visit parameters and end state travel as whole structs, and the finish step reads part of them
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_top.sv" -match "*'end_param'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_top.sv" -match "*'end_state'*"
// a marker never reaches the setup stage
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_setup.sv" -match "*'visit_q'*"
// code helpers take whole positions and states, and each mode reads its own bits
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_pkg.sv" -match "*function variable*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/corr/hwk_corr_arm.sv" -match "*function variable*"
// the inverse lfsr step relies on bit 26 of every maximal mask being set
lint_off -rule UNUSEDSIGNAL -file "*/rtl/code/hwk_code_pkg.sv" -match "*'poly'*"
