[tasks]
rules
chain

[options]
mode prove
depth 1
rules: timeout 600
chain: timeout 1200

[engines]
rules: smtbmc yices
chain: smtbmc bitwuzla

[script]
rules: read_slang -D SYNTHESIS -D JMD_REDUCED -G CHAIN=0 --top ingress_props jmd_pkg.sv jmd_ram_sp.sv jmd_rr_arb.sv jmd_page_pool.sv jmd_ingress_rx.sv jmd_ingress_credit.sv jmd_ingress.sv page_shadow.sv ingress_props.sv
# The unit takes its sizes from the package alone, so the chain task reads a
# copy of the package with the sizes of chain_sizes.sed and stops unless all
# four lines changed
chain: exec -expect-return 0 -- sed -f chain_sizes.sed jmd_pkg.sv > chain_pkg.sv
chain: exec -expect-stdout ^4$ -- diff jmd_pkg.sv chain_pkg.sv | grep -c '^>'
chain: read_slang -D SYNTHESIS -D JMD_REDUCED -G CHAIN=1 --top ingress_props chain_pkg.sv jmd_ram_sp.sv jmd_rr_arb.sv jmd_page_pool.sv jmd_ingress_rx.sv jmd_ingress_credit.sv jmd_ingress.sv page_shadow.sv ingress_props.sv
# The chain task cuts the receiver and the credit unit
chain: cutpoint w:u_dut.vec_valid w:u_dut.vec_ctx w:u_dut.vec_stored w:u_dut.vec_last w:u_dut.credit_avail w:u_dut.credit_busy
prep -top ingress_props
# The chain task maps the memories to flops, which is also how the
# simulators see them. Left as arrays, the egress induction fails on
# h_head_meta with a trace whose metadata memory breaks the state it assumed.
chain: memory_map
chain: opt -fast

[files]
rtl/jmd_pkg.sv
rtl/common/jmd_ram_sp.sv
rtl/common/jmd_rr_arb.sv
rtl/jmd_page_pool.sv
rtl/jmd_ingress_rx.sv
rtl/jmd_ingress_credit.sv
rtl/jmd_ingress.sv
dv/formal/page_shadow.sv
dv/formal/chain_sizes.sed
dv/formal/ingress_props.sv
