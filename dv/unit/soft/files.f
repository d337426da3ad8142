rtl/jmd_pkg.sv
rtl/jmd_soft_prior.sv
rtl/jmd_soft_sort.sv
rtl/jmd_soft.sv
dv/model/jmd_model.cpp
dv/unit/soft/tb_soft_ref.cpp
