[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/loop/hwk_loop_pkg.sv rtl/lock/hwk_lock_pkg.sv rtl/be/hwk_be_pkg.sv rtl/common/hwk_fifo_sync.sv rtl/be/hwk_be_done.sv formal_be_done.sv --top formal_be_done
prep -top formal_be_done

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv ../../rtl/pkg/hwk_pkg.sv
rtl/loop/hwk_loop_pkg.sv ../../rtl/loop/hwk_loop_pkg.sv
rtl/lock/hwk_lock_pkg.sv ../../rtl/lock/hwk_lock_pkg.sv
rtl/be/hwk_be_pkg.sv ../../rtl/be/hwk_be_pkg.sv
rtl/common/hwk_fifo_sync.sv ../../rtl/common/hwk_fifo_sync.sv
rtl/be/hwk_be_done.sv ../../rtl/be/hwk_be_done.sv
formal_be_done.sv
