`verilator_config
// side-band structs carry the whole frame description, and each stage reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/*.sv" -match "*side*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/*.sv" -match "*tag*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_peak.sv" -match "*s2_q*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_peak.sv" -match "*t3_q*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_peak.sv" -match "*ctx_use*"
// the controller reads only the request fields that sequence the search
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_ctrl.sv" -match "*req_i*"
// the code generator is always restarted from its load state, so its register state is not read back
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_ctrl.sv" -match "*gen_g*"
