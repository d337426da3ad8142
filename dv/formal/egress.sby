[tasks]
rules
chain

[options]
mode prove
depth 1
rules: timeout 600
chain: timeout 1200

[engines]
smtbmc bitwuzla

[script]
rules: read_slang -D SYNTHESIS -D JMD_REDUCED -G CHAIN=0 --top egress_props jmd_pkg.sv jmd_ram_sp.sv jmd_ram_1r1w.sv jmd_rr_arb.sv jmd_page_pool.sv jmd_egress_pack.sv jmd_egress_out.sv jmd_egress_rsv.sv jmd_egress_chain.sv jmd_egress_store.sv jmd_egress.sv page_shadow.sv egress_props.sv
# The unit takes its sizes from the package alone, so the chain task reads a
# copy of the package with the sizes of chain_sizes.sed and stops unless all
# four lines changed
chain: exec -expect-return 0 -- sed -f chain_sizes.sed jmd_pkg.sv > chain_pkg.sv
chain: exec -expect-stdout ^4$ -- diff jmd_pkg.sv chain_pkg.sv | grep -c '^>'
chain: read_slang -D SYNTHESIS -D JMD_REDUCED -G CHAIN=1 --top egress_props chain_pkg.sv jmd_ram_sp.sv jmd_ram_1r1w.sv jmd_rr_arb.sv jmd_page_pool.sv jmd_egress_pack.sv jmd_egress_out.sv jmd_egress_rsv.sv jmd_egress_chain.sv jmd_egress_store.sv jmd_egress.sv page_shadow.sv egress_props.sv
# The packer is cut, so its words and their metadata are free, and so is
# the LLR data read from the word RAM, which no page decision depends on
cutpoint w:u_dut.wr_valid w:u_dut.wr_ctx w:u_dut.wr_meta w:u_dut.ram_rdata
prep -top egress_props
# The chain task maps the memories to flops, which is also how the
# simulators see them. Left as arrays, the egress induction fails on
# h_head_meta with a trace whose metadata memory breaks the state it assumed.
chain: memory_map
chain: opt -fast

[files]
rtl/jmd_pkg.sv
rtl/common/jmd_ram_sp.sv
rtl/common/jmd_ram_1r1w.sv
rtl/common/jmd_rr_arb.sv
rtl/jmd_page_pool.sv
rtl/jmd_egress_pack.sv
rtl/jmd_egress_out.sv
rtl/jmd_egress_rsv.sv
rtl/jmd_egress_chain.sv
rtl/jmd_egress_store.sv
rtl/jmd_egress.sv
dv/formal/page_shadow.sv
dv/formal/chain_sizes.sed
dv/formal/egress_props.sv
