[options]
mode prove
timeout 900
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/common/hwk_sync2.sv rtl/common/hwk_rst_sync.sv rtl/common/hwk_fifo_async.sv formal_fifo_async.sv --top formal_fifo_async -G Width=3
prep -top formal_fifo_async

[files]
rtl/common/hwk_assert.svh ../../rtl/common/hwk_assert.svh
rtl/common/hwk_sync2.sv ../../rtl/common/hwk_sync2.sv
rtl/common/hwk_rst_sync.sv ../../rtl/common/hwk_rst_sync.sv
rtl/common/hwk_fifo_async.sv ../../rtl/common/hwk_fifo_async.sv
formal_fifo_async.sv
