[tasks]
order
dumps
markers

[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D ORDER -I rtl/common rtl/pkg/hwk_pkg.sv rtl/loop/hwk_loop_pkg.sv rtl/lock/hwk_lock_pkg.sv rtl/be/hwk_be_pkg.sv rtl/common/hwk_fifo_sync.sv rtl/common/hwk_ram_1r1w.sv hwk_ram_sp_keep.sv rtl/be/hwk_be_queue.sv formal_be_queue.sv --top formal_be_queue
dumps: read_slang -D SYNTHESIS -D DUMPS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/loop/hwk_loop_pkg.sv rtl/lock/hwk_lock_pkg.sv rtl/be/hwk_be_pkg.sv rtl/common/hwk_fifo_sync.sv rtl/common/hwk_ram_1r1w.sv hwk_ram_sp_keep.sv rtl/be/hwk_be_queue.sv formal_be_queue.sv --top formal_be_queue
markers: read_slang -D SYNTHESIS -D MARKERS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/loop/hwk_loop_pkg.sv rtl/lock/hwk_lock_pkg.sv rtl/be/hwk_be_pkg.sv rtl/common/hwk_fifo_sync.sv rtl/common/hwk_ram_1r1w.sv hwk_ram_sp_keep.sv rtl/be/hwk_be_queue.sv formal_be_queue.sv --top formal_be_queue
prep -top formal_be_queue

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv ../../rtl/pkg/hwk_pkg.sv
rtl/loop/hwk_loop_pkg.sv ../../rtl/loop/hwk_loop_pkg.sv
rtl/lock/hwk_lock_pkg.sv ../../rtl/lock/hwk_lock_pkg.sv
rtl/be/hwk_be_pkg.sv ../../rtl/be/hwk_be_pkg.sv
rtl/common/hwk_fifo_sync.sv ../../rtl/common/hwk_fifo_sync.sv
rtl/common/hwk_ram_1r1w.sv ../../rtl/common/hwk_ram_1r1w.sv
rtl/be/hwk_be_queue.sv ../../rtl/be/hwk_be_queue.sv
hwk_ram_sp_keep.sv
formal_be_queue.sv
