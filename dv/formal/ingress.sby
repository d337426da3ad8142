[tasks]
rules
chain

[options]
mode prove
depth 1
rules: timeout 600
chain: timeout 3600

[engines]
smtbmc yices

[script]
rules: read_slang -D SYNTHESIS -D JMD_REDUCED -G CHAIN=0 --top ingress_props jmd_pkg.sv jmd_ram_sp.sv jmd_rr_arb.sv jmd_page_pool.sv jmd_ingress_rx.sv jmd_ingress_credit.sv jmd_ingress.sv page_shadow.sv ingress_props.sv
chain: read_slang -D SYNTHESIS -D JMD_REDUCED -G CHAIN=1 --top ingress_props jmd_pkg.sv jmd_ram_sp.sv jmd_rr_arb.sv jmd_page_pool.sv jmd_ingress_rx.sv jmd_ingress_credit.sv jmd_ingress.sv page_shadow.sv ingress_props.sv
# The chain task cuts the receiver and the credit unit
chain: cutpoint w:u_dut.vec_valid w:u_dut.vec_ctx w:u_dut.vec_stored w:u_dut.vec_last w:u_dut.credit_avail w:u_dut.credit_busy
prep -top ingress_props

[files]
rtl/jmd_pkg.sv
rtl/common/jmd_ram_sp.sv
rtl/common/jmd_rr_arb.sv
rtl/jmd_page_pool.sv
rtl/jmd_ingress_rx.sv
rtl/jmd_ingress_credit.sv
rtl/jmd_ingress.sv
dv/formal/page_shadow.sv
dv/formal/ingress_props.sv
