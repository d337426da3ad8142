rtl/jmd_pkg.sv
rtl/jmd_merge_cell.sv
rtl/jmd_bitonic_merge.sv
rtl/jmd_bmrg.sv
