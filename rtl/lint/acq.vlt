`verilator_config
// side-band structs carry the whole frame description, and each stage reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/*.sv" -match "*side*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/*.sv" -match "*tag*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_peak.sv" -match "*s2_q*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_peak.sv" -match "*t3_q*"
// the controller reads only the request fields that sequence the search
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_ctrl.sv" -match "*req_i*"
// the code generator is always restarted from its load state, so its register state is not read back
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_ctrl.sv" -match "*gen_g*"
// the controller keeps only the lock flags and the generation of the epoch fields
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_feed.sv" -match "*fields_i*"
// the product and search stages read only the request fields of their own step
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_top.sv" -match "*'req'*"
// the chip of the peak is the upper part of 1023 times its position
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_feed.sv" -match "*peak_scaled_q*"
// the cm setup reads the window registers, and of the latch entry the code phase, carrier rate and generation
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_cm_setup.sv" -match "*req_i*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_cm_setup.sv" -match "*entry_q*"
// quotients and products whose upper bits are zero by the operand ranges, or wrap to 32 bits by definition
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_cm_setup.sv" -match "*pos_quot*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_cm_setup.sv" -match "*whole_quot*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_cm_setup.sv" -match "*whole_scaled*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_cm_setup.sv" -match "*rem_scaled*"
// the code position needs only the quotient of its division
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_cm_setup.sv" -match "*pos_rem*"
// the window start and anchor go to the record, and the sequencer uses the slot, fraction and centre
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_ctrl.sv" -match "*window_i*"
// only the output bit of the stepped generator state is needed for the next chip
lint_off -rule UNUSEDSIGNAL -file "*/rtl/acq/hwk_acq_cm_code.sv" -match "*stepped*"
