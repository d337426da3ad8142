rtl/jmd_pkg.sv
rtl/jmd_merge_cell.sv
rtl/jmd_bitonic_merge.sv
rtl/jmd_lvl_cancel.sv
rtl/jmd_lvl_enumerate.sv
rtl/jmd_lvl_metric.sv
rtl/jmd_lvl.sv
rtl/jmd_bmrg.sv
rtl/jmd_level.sv
dv/unit/lvl/tb_lvl_top.sv
