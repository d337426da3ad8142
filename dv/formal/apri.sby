[tasks]
pages
cover

[options]
pages: mode prove
pages: depth 1
pages: timeout 600
cover: mode cover
cover: depth 40
cover: timeout 600

[engines]
smtbmc bitwuzla

[script]
# The unit takes its sizes from the package alone, so each task reads a copy
# of the package with the sizes of apri_sizes.sed and stops unless all five
# lines changed
exec -expect-return 0 -- sed -f apri_sizes.sed jmd_pkg.sv > apri_pkg.sv
exec -expect-stdout ^5$ -- diff jmd_pkg.sv apri_pkg.sv | grep -c '^>'
read_slang -D SYNTHESIS -D JMD_REDUCED --top apri_props apri_pkg.sv jmd_page_pool.sv jmd_apri_chain.sv page_shadow.sv apri_props.sv
prep -top apri_props
memory_map
opt -fast

[files]
rtl/jmd_pkg.sv
rtl/jmd_page_pool.sv
rtl/jmd_apri_chain.sv
dv/formal/page_shadow.sv
dv/formal/apri_sizes.sed
dv/formal/apri_props.sv
