rtl/jmd_pkg.sv
rtl/common/jmd_ram_1r1w.sv
rtl/common/jmd_ram_sp.sv
rtl/common/jmd_fifo.sv
rtl/common/jmd_rr_arb.sv
rtl/jmd_page_pool.sv
rtl/jmd_chst_bank.sv
rtl/jmd_merge_cell.sv
rtl/jmd_bitonic_merge.sv
rtl/jmd_axi_rd.sv
rtl/jmd_ingress_rx.sv
rtl/jmd_ingress_credit.sv
rtl/jmd_ingress.sv
rtl/jmd_egress_pack.sv
rtl/jmd_egress_out.sv
rtl/jmd_egress_rsv.sv
rtl/jmd_egress_chain.sv
rtl/jmd_egress_store.sv
rtl/jmd_egress.sv
rtl/jmd_sched_apri.sv
rtl/jmd_apri_chain.sv
dv/formal/fifo_sva.sv
dv/formal/arb_sva.sv
dv/formal/pool_sva.sv
dv/formal/bank_sva.sv
dv/formal/merge_sva.sv
dv/formal/axi_sva.sv
dv/formal/ingress_sva.sv
dv/formal/egress_sva.sv
dv/formal/claim_sva.sv
dv/formal/apri_sva.sv
dv/formal/page_shadow.sv
dv/formal/ingress_props.sv
dv/formal/egress_props.sv
dv/formal/apri_props.sv
dv/formal/tb_formal_reset.sv
dv/formal/tb_formal_fifo.sv
dv/formal/tb_formal_arb.sv
dv/formal/tb_formal_pool.sv
dv/formal/tb_formal_bank.sv
dv/formal/tb_formal_merge.sv
dv/formal/tb_formal_axi.sv
dv/formal/tb_formal_ingress.sv
dv/formal/tb_formal_egress.sv
dv/formal/tb_formal_claim.sv
dv/formal/tb_formal_apri.sv
