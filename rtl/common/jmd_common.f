rtl/common/jmd_ram_sp.sv
rtl/common/jmd_ram_1r1w.sv
rtl/common/jmd_fifo.sv
rtl/common/jmd_cmul.sv
rtl/common/jmd_rr_arb.sv
