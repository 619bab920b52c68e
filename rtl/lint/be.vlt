`verilator_config
// contexts and settings travel as whole structs, and each pipeline step reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_top.sv" -match "*'entry_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_track.sv" -match "*'lock_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_track.sv" -match "*'filter_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_lock.sv" -match "*'clear_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_done.sv" -match "*'issue_ctx_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_done.sv" -match "*'retire_ctx_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_done.sv" -match "*'partner_cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_done.sv" -match "*'rob_head_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_chan.sv" -match "*'done_ctx_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_chan.sv" -match "*'install_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_chan.sv" -match "*'token_entry_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_install.sv" -match "*'peer_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_ctl.sv" -match "*'newest_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_ctl.sv" -match "*'ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_ctl.sv" -match "*'newest'*"
// the very early and very late arms stay in the dump buffer for multipath and handover use
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_top.sv" -match "*'dump_ram_rdata'*"
// the dump offset is only passed on to the lock unit, which reads part of it
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_queue.sv" -match "*'be_entry_i'*"
// aid_q holds wrap_32(q), so the sign bit of the 33-bit quotient is dropped
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_install.sv" -match "*'split_quot_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_done.sv" -match "*'split_quot_i'*"
// each step of the context buffer reads its own fields of a shared entry
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_ctx_buf.sv" -match "*'entry_ctx_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_ctx_buf.sv" -match "*_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_ctx_buf.sv" -match "*'issue_lock'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_ctx_buf.sv" -match "*'lock_disc'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_ctx_buf.sv" -match "*'filter_lock'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/be/hwk_be_track.sv" -match "*'lock_head_flags'*"
// shared products are 64 bits wide, and each user keeps the bits its operand ranges can reach
lint_off -rule UNUSEDSIGNAL -file "*/rtl/loop/hwk_loop_*.sv" -match "*'mul_*_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/loop/hwk_loop_filter.sv" -match "*'value'*"
