rtl/jmd_pkg.sv
rtl/common/jmd_cmul.sv
rtl/jmd_rot_operand.sv
rtl/jmd_rot_sum.sv
rtl/jmd_rot.sv
dv/model/jmd_model.cpp
dv/unit/rot/tb_rot_ref.cpp
