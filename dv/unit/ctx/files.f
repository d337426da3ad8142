rtl/jmd_pkg.sv
rtl/jmd_ctx.sv
