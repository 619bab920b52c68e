${HWK_ROOT}/rtl/be/hwk_be_top.sv
