${HWK_ROOT}/rtl/be/hwk_be_pkg.sv
${HWK_ROOT}/rtl/be/hwk_be_regs.sv
${HWK_ROOT}/rtl/be/hwk_be_ctl.sv
${HWK_ROOT}/rtl/be/hwk_be_install.sv
${HWK_ROOT}/rtl/be/hwk_be_chan.sv
${HWK_ROOT}/rtl/be/hwk_be_done.sv
${HWK_ROOT}/rtl/be/hwk_be_ctx_buf.sv
${HWK_ROOT}/rtl/be/hwk_be_queue.sv
${HWK_ROOT}/rtl/be/hwk_be_track.sv
${HWK_ROOT}/rtl/be/hwk_be_cross.sv
${HWK_ROOT}/rtl/be/hwk_be_lock.sv
${HWK_ROOT}/rtl/be/hwk_be_disc.sv
${HWK_ROOT}/rtl/be/hwk_be_arith.sv
${HWK_ROOT}/rtl/be/hwk_be_arith_link.sv
${HWK_ROOT}/rtl/be/hwk_be_top.sv
