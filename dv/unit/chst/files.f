rtl/jmd_pkg.sv
rtl/common/jmd_ram_sp.sv
rtl/jmd_chst_bank.sv
rtl/jmd_chst.sv
