[tasks]
ctx4

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D JMD_REDUCED -G TAG_W=2 --top axi_props jmd_pkg.sv jmd_fifo.sv jmd_rr_arb.sv jmd_axi_rd.sv axi_props.sv
prep -top axi_props

[files]
rtl/jmd_pkg.sv
rtl/common/jmd_fifo.sv
rtl/common/jmd_rr_arb.sv
rtl/jmd_axi_rd.sv
dv/formal/axi_props.sv
