rtl/jmd_pkg.sv
rtl/common/jmd_ram_sp.sv
rtl/common/jmd_ram_1r1w.sv
rtl/common/jmd_rr_arb.sv
rtl/jmd_page_pool.sv
rtl/jmd_apri_rx.sv
rtl/jmd_apri_credit.sv
rtl/jmd_apri_chain.sv
rtl/jmd_apri_write.sv
rtl/jmd_apri_read.sv
rtl/jmd_apri_delay.sv
rtl/jmd_apri.sv
