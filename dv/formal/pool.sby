[tasks]
pages8

[options]
mode prove
depth 1
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G PAGES=8 -G OWNERS=4 -G FREE_PORTS=1 --top pool_props jmd_page_pool.sv pool_props.sv
prep -top pool_props

[files]
rtl/jmd_page_pool.sv
dv/formal/pool_props.sv
