rtl/jmd_pkg.sv
rtl/jmd_csr_axil.sv
rtl/jmd_csr.sv
dv/unit/common/tb_common_pkg.sv
