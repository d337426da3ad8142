[tasks]
rules
chain

[options]
mode prove
depth 1
rules: timeout 600
chain: timeout 3600

[engines]
smtbmc bitwuzla

[script]
rules: read_slang -D SYNTHESIS -D JMD_REDUCED -G CHAIN=0 --top egress_props jmd_pkg.sv jmd_ram_sp.sv jmd_ram_1r1w.sv jmd_rr_arb.sv jmd_page_pool.sv jmd_egress_pack.sv jmd_egress_out.sv jmd_egress_rsv.sv jmd_egress_chain.sv jmd_egress_store.sv jmd_egress.sv egress_props.sv
chain: read_slang -D SYNTHESIS -D JMD_REDUCED -G CHAIN=1 --top egress_props jmd_pkg.sv jmd_ram_sp.sv jmd_ram_1r1w.sv jmd_rr_arb.sv jmd_page_pool.sv jmd_egress_pack.sv jmd_egress_out.sv jmd_egress_rsv.sv jmd_egress_chain.sv jmd_egress_store.sv jmd_egress.sv egress_props.sv
# The packer is cut, so its words and their metadata are free, and so is
# the LLR data read from the word RAM, which no page decision depends on
cutpoint w:u_dut.wr_valid w:u_dut.wr_ctx w:u_dut.wr_meta w:u_dut.ram_rdata
prep -top egress_props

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
dv/formal/egress_props.sv
