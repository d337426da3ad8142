rtl/jmd_pkg.sv
rtl/common/jmd_ram_sp.sv
rtl/common/jmd_ram_1r1w.sv
rtl/common/jmd_rr_arb.sv
rtl/jmd_page_pool.sv
rtl/jmd_ingress_rx.sv
rtl/jmd_ingress_credit.sv
rtl/jmd_ingress.sv
rtl/jmd_egress_pack.sv
rtl/jmd_egress_out.sv
rtl/jmd_egress_rsv.sv
rtl/jmd_egress_chain.sv
rtl/jmd_egress_store.sv
rtl/jmd_egress.sv
dv/unit/pool/tb_pool_pkg.sv
dv/unit/pool/tb_pool_ingress.sv
dv/unit/pool/tb_pool_egress.sv
