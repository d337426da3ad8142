-f rtl/common/jmd_common.f
dv/unit/common/tb_common_pkg.sv
dv/unit/common/tb_common_fifo.sv
dv/unit/common/tb_common_rr_arb.sv
dv/unit/common/tb_common_cmul.sv
dv/unit/common/tb_common_ram_sp.sv
dv/unit/common/tb_common_ram_1r1w.sv
