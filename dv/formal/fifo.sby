[tasks]
flops
ram

[options]
mode prove
ram: depth 1
timeout 600

[engines]
flops: abc pdr
ram: smtbmc bitwuzla

[script]
flops: read_slang -D SYNTHESIS -G WIDTH=8 -G DEPTH=4 --top fifo_props jmd_ram_1r1w.sv jmd_fifo.sv fifo_props.sv
ram: read_slang -D SYNTHESIS -G WIDTH=1025 -G DEPTH=4 --top fifo_props jmd_ram_1r1w.sv jmd_fifo.sv fifo_props.sv
prep -top fifo_props

[files]
rtl/common/jmd_ram_1r1w.sv
rtl/common/jmd_fifo.sv
dv/formal/fifo_props.sv
