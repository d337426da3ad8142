[tasks]
stores3

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G STORES=3 --top bank_props jmd_pkg.sv jmd_chst_bank.sv bank_props.sv
prep -top bank_props

[files]
rtl/jmd_pkg.sv
rtl/jmd_chst_bank.sv
dv/formal/bank_props.sv
