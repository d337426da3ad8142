[tasks]
pages8
pages4_ports2

[options]
mode prove
depth 1
timeout 600

[engines]
pages8: smtbmc bitwuzla
pages4_ports2: smtbmc yices

[script]
pages8: read_slang -D SYNTHESIS -G PAGES=8 -G OWNERS=4 -G FREE_PORTS=1 --top pool_props jmd_page_pool.sv pool_props.sv
pages4_ports2: read_slang -D SYNTHESIS -G PAGES=4 -G OWNERS=2 -G FREE_PORTS=2 --top pool_props jmd_page_pool.sv pool_props.sv
prep -top pool_props

[files]
rtl/jmd_page_pool.sv
dv/formal/pool_props.sv
