rtl/jmd_pkg.sv
rtl/jmd_soft.sv
dv/model/jmd_model.cpp
dv/unit/soft/tb_soft_ref.cpp
