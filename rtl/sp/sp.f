${HWK_ROOT}/rtl/sp/hwk_sp_top.sv
