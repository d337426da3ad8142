rtl/jmd_pkg.sv
-f rtl/common/jmd_common.f
rtl/jmd_rsqrt_table.sv
rtl/jmd_rsqrt.sv
rtl/jmd_sqrd_scalar.sv
rtl/jmd_sqrd_lane.sv
rtl/jmd_sqrd_tree.sv
rtl/jmd_sqrd_tag.sv
rtl/jmd_sqrd_matrix.sv
rtl/jmd_sqrd_operand.sv
rtl/jmd_sqrd_accum.sv
rtl/jmd_sqrd_result.sv
rtl/jmd_sqrd_dp.sv
rtl/jmd_sqrd_wb.sv
rtl/jmd_sqrd_ctrl.sv
rtl/jmd_sqrd_load.sv
rtl/jmd_sqrd_job.sv
rtl/jmd_sqrd.sv
