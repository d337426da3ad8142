rtl/jmd_pkg.sv
rtl/common/jmd_ram_sp.sv
rtl/jmd_chst_bank.sv
rtl/jmd_chst_control.sv
rtl/jmd_chst_qh_store.sv
rtl/jmd_chst_row_store.sv
rtl/jmd_chst_soft_store.sv
rtl/jmd_chst.sv
