[tasks]
dispatch
complete

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
dispatch: read_slang -D SYNTHESIS -D DISPATCH -I rtl/common rtl/pkg/hwk_pkg.sv rtl/loop/hwk_loop_pkg.sv rtl/lock/hwk_lock_pkg.sv rtl/be/hwk_be_pkg.sv rtl/common/hwk_fifo_sync.sv rtl/common/hwk_ram_1r1w.sv hwk_ram_sp_free.sv rtl/be/hwk_be_queue.sv rtl/be/hwk_be_done.sv formal_be_order.sv --top formal_be_order
complete: read_slang -D SYNTHESIS -D COMPLETE -I rtl/common rtl/pkg/hwk_pkg.sv rtl/loop/hwk_loop_pkg.sv rtl/lock/hwk_lock_pkg.sv rtl/be/hwk_be_pkg.sv rtl/common/hwk_fifo_sync.sv rtl/common/hwk_ram_1r1w.sv hwk_ram_sp_free.sv rtl/be/hwk_be_queue.sv rtl/be/hwk_be_done.sv formal_be_order.sv --top formal_be_order
setundef -undriven -anyseq
prep -top formal_be_order

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv ../../rtl/pkg/hwk_pkg.sv
rtl/loop/hwk_loop_pkg.sv ../../rtl/loop/hwk_loop_pkg.sv
rtl/lock/hwk_lock_pkg.sv ../../rtl/lock/hwk_lock_pkg.sv
rtl/be/hwk_be_pkg.sv ../../rtl/be/hwk_be_pkg.sv
rtl/common/hwk_fifo_sync.sv ../../rtl/common/hwk_fifo_sync.sv
rtl/common/hwk_ram_1r1w.sv ../../rtl/common/hwk_ram_1r1w.sv
rtl/be/hwk_be_queue.sv ../../rtl/be/hwk_be_queue.sv
rtl/be/hwk_be_done.sv ../../rtl/be/hwk_be_done.sv
hwk_ram_sp_free.sv
formal_be_order.sv
