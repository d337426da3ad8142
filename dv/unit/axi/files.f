rtl/jmd_pkg.sv
-f rtl/common/jmd_common.f
rtl/jmd_axi_rd.sv
rtl/jmd_jobq_ctx.sv
rtl/jmd_jobq.sv
dv/unit/common/tb_common_pkg.sv
