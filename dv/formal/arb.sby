[tasks]
n4
n3

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
n4: read_slang -D SYNTHESIS -G N=4 --top arb_props jmd_rr_arb.sv arb_props.sv
n3: read_slang -D SYNTHESIS -G N=3 --top arb_props jmd_rr_arb.sv arb_props.sv
prep -top arb_props

[files]
rtl/common/jmd_rr_arb.sv
dv/formal/arb_props.sv
