[tasks]
rules
chain

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc yices

[script]
rules: read_slang -D SYNTHESIS -D JMD_REDUCED -G CHAIN=0 --top ingress_pages_props jmd_pkg.sv jmd_ram_sp.sv jmd_rr_arb.sv jmd_page_pool.sv jmd_ingress_rx.sv jmd_ingress_credit.sv jmd_ingress.sv ingress_pages_props.sv
chain: read_slang -D SYNTHESIS -D JMD_REDUCED -G CHAIN=1 --top ingress_pages_props jmd_pkg.sv jmd_ram_sp.sv jmd_rr_arb.sv jmd_page_pool.sv jmd_ingress_rx.sv jmd_ingress_credit.sv jmd_ingress.sv ingress_pages_props.sv
prep -top ingress_pages_props

[files]
rtl/jmd_pkg.sv
rtl/common/jmd_ram_sp.sv
rtl/common/jmd_rr_arb.sv
rtl/jmd_page_pool.sv
rtl/jmd_ingress_rx.sv
rtl/jmd_ingress_credit.sv
rtl/jmd_ingress.sv
dv/formal/ingress_pages_props.sv
