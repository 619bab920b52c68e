[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -I rtl/common rtl/pkg/hwk_pkg.sv rtl/code/hwk_code_pkg.sv rtl/acq/hwk_acq_pkg.sv hwk_ram_sp.sv rtl/acq/hwk_acq_latch.sv gold.sv gate.sv M40.sv --top context_m40
prep -top context_m40

[files]
rtl/common/hwk_assert.svh rtl/common/hwk_assert.svh
rtl/pkg/hwk_pkg.sv rtl/pkg/hwk_pkg.sv
rtl/code/hwk_code_pkg.sv rtl/code/hwk_code_pkg.sv
rtl/acq/hwk_acq_pkg.sv rtl/acq/hwk_acq_pkg.sv
rtl/acq/hwk_acq_latch.sv rtl/acq/hwk_acq_latch.sv
hwk_ram_sp.sv
gold.sv
gate.sv
M40.sv
